// Store pipeline of the L1 data cache's store port: cacheable committed stores, one a cycle.
// Stages: A (acceptance, in wh_dcache_store: the tag copy is read), L (lookup: the tag compare
// of wh_dcache_store, the old word's bank read for a partial store, the MSHR lookup of a
// miss), W (the merged word and the dirty bit written). L looks up when the serial engine is
// idle (serial_idle_i) and its tag read is current; a store parked in the serial engine goes
// first and the store behind it reads its tag again. A partial store reads its word's bank,
// unless W writes that word in this cycle (the merged word is forwarded); when W writes
// another word of the same bank, L reads its tag again and looks up in the next cycle. A miss
// merges its bytes into an MSHR (l_merge_o) or, without one, parks in the serial engine
// (l_park_o). hz_*_o: the lines of the answered stores in L and W, not yet in the arrays.
module wh_dcache_store_pipe
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    // A: a store accepted into L
    input logic accept_i,
    input paddr_t req_paddr_i,
    input logic [63:0] req_wdata_i,
    input logic [7:0] req_mask_i,
    input logic req_priv_i,
    // Serial engine and install interlock
    input logic serial_idle_i,
    input logic ins_block_i,
    // L: tag compare and MSHR lookup answers
    input logic hit_i,
    input dc_way_t hit_way_i,
    input logic lk_ok_i,
    input logic lk_full_i,
    // L state and outcome
    output logic l_valid_o,
    output logic l_reread_o,  // L reads its tag again
    output paddr_t l_paddr_o,
    output logic [63:0] l_wdata_o,
    output logic [7:0] l_mask_o,
    output logic l_priv_o,
    output logic l_go_o,  // L looks up this cycle
    output logic l_read_o,  // L needs its old word
    output logic l_stall_o,  // that bank is written by W
    output logic l_hit_o,
    output logic l_miss_o,
    output logic l_park_o,  // a miss without an MSHR
    output logic l_merge_o,  // a miss into an MSHR
    // W: the merged word, from the bank read in L or the word W wrote in the cycle before
    input logic [DcBanks-1:0][63:0] bank_rdata_i,
    output logic w_valid_o,
    output logic [PAddrWidth-DcWordBits-1:0] w_word_o,
    output dc_way_t w_way_o,
    output logic [63:0] w_merged_o,
    // Lines of answered stores not yet in the arrays: L, W
    output logic [1:0] hz_valid_o,
    output dc_line_addr_t [1:0] hz_line_o
);

  localparam int unsigned WordAddrBits = PAddrWidth - DcWordBits;

  logic        l_fwd;  // L's word is the one W writes: forwarded, not read
  logic        l_to_w;
  logic [63:0] w_wdata_q;
  logic [ 7:0] w_mask_q;
  logic        w_fwd_q;  // old word from the write of the cycle before
  logic [63:0] last_word_q;  // word written by W in the cycle before
  logic [63:0] w_old;
  logic [63:0] w_mask_bits;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      w_mask_bits[8*i+:8] = {8{w_mask_q[i]}};
    end
  end

  assign l_go_o = l_valid_o && !l_reread_o && serial_idle_i;
  assign l_fwd = w_valid_o && (l_paddr_o[PAddrWidth-1:DcWordBits] == w_word_o);
  assign l_read_o = !(&l_mask_o) && !l_fwd;
  assign l_stall_o = l_go_o && l_read_o && w_valid_o &&
                     (l_paddr_o[DcWordBits+:DcBankBits] == w_word_o[DcBankBits-1:0]);
  assign l_hit_o = l_go_o && !l_stall_o && hit_i;
  assign l_miss_o = l_go_o && !l_stall_o && !hit_i;
  assign l_park_o = l_miss_o && lk_full_i;
  assign l_merge_o = l_miss_o && lk_ok_i;
  assign l_to_w = l_hit_o;

  assign w_old = w_fwd_q ? last_word_q : bank_rdata_i[w_word_o[DcBankBits-1:0]];
  assign w_merged_o = (w_old & ~w_mask_bits) | (w_wdata_q & w_mask_bits);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      l_valid_o  <= 1'b0;
      l_reread_o <= 1'b0;
      w_valid_o  <= 1'b0;
    end else begin
      if (accept_i) begin
        l_valid_o  <= 1'b1;
        // Behind a store that parks, the tag read of this cycle is not used
        l_reread_o <= l_park_o;
      end else if (l_go_o && !l_stall_o) begin
        l_valid_o  <= 1'b0;
        l_reread_o <= 1'b0;
      end else if (l_stall_o || l_park_o) begin
        l_reread_o <= 1'b1;
      end else if (l_valid_o && l_reread_o && serial_idle_i && !ins_block_i) begin
        l_reread_o <= 1'b0;
      end
      if (l_park_o) begin
        // The parked store leaves L for the serial engine; L holds the store behind it.
        l_valid_o <= accept_i;
      end
      w_valid_o <= l_to_w;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      l_paddr_o <= req_paddr_i;
      l_wdata_o <= req_wdata_i;
      l_mask_o  <= req_mask_i;
      l_priv_o  <= req_priv_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l_to_w) begin
      w_word_o  <= l_paddr_o[PAddrWidth-1:DcWordBits];
      w_way_o   <= hit_way_i;
      w_wdata_q <= l_wdata_o;
      w_mask_q  <= l_mask_o;
      w_fwd_q   <= l_fwd;
    end
    if (w_valid_o) begin
      last_word_q <= w_merged_o;
    end
  end

  assign hz_valid_o[0] = l_valid_o;
  assign hz_line_o[0]  = l_paddr_o[PAddrWidth-1:DcOffsetBits];
  assign hz_valid_o[1] = w_valid_o;
  assign hz_line_o[1]  = w_word_o[WordAddrBits-1:DcBankBits];

endmodule
