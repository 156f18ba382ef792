// One load pipe of the L1 data cache, with its own copy of the tag array.
//
// Latency: a request in T reads the tag copy; in T+1 the tags are compared (hit_o, way_o)
// and wh_dcache decides the outcome (s1_* inputs: nack, miss accepted by an MSHR, error for a
// walker whose refill failed); the response registers drive resp_* in T+2. The hit data is
// muxed by wh_dcache from the data bank named by resp_bank_o. kill_i in T+1 suppresses the
// response only. req_nack_i in T marks a request refused before the lookup (a tag write);
// the bank-conflict refusal is decided in T+1 by wh_dcache_load.
// The tag copy is written by the install engine; a write in T replaces the read, so
// wh_dcache raises req_nack_i in that cycle.
module wh_dcache_load_pipe
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    // Request, cycle T
    input logic req_valid_i,
    input paddr_t req_paddr_i,
    input logic req_src_i,  // requester tag carried to the response (walker)
    input logic req_nack_i,
    // Tag copy write from the install engine
    input logic tag_we_i,
    input dc_set_t tag_wset_i,
    input dc_tag_row_t tag_wdata_i,
    // Lookup, cycle T+1
    output logic s1_valid_o,
    output paddr_t s1_paddr_o,
    output logic s1_src_o,
    output logic s1_early_nack_o,
    input logic [DcacheWays-1:0] s1_way_valid_i,  // valid bits of the set of s1_paddr_o
    output logic s1_hit_o,
    output dc_way_t s1_way_o,
    input logic s1_kill_i,
    input logic s1_nack_i,  // final refusal (early, bank busy, no MSHR)
    input logic s1_miss_i,  // miss accepted: merged or allocated
    input logic s1_err_i,  // a walker's refill of this line failed: answer an error
    input dc_mshr_id_t s1_mshr_i,
    // Response, cycle T+2
    output logic resp_valid_o,
    output logic resp_src_o,
    output logic resp_hit_o,
    output logic resp_miss_o,
    output logic resp_nack_o,
    output logic resp_err_o,
    output dc_mshr_id_t resp_mshr_o,
    output dc_bank_t resp_bank_o
);

  // Response classes, one-hot in the response registers.
  typedef struct packed {
    logic hit;
    logic miss;
    logic nack;
    logic err;
  } resp_kind_t;

  logic                         s1_valid_q;
  paddr_t                       s1_paddr_q;
  logic                         s1_src_q;
  logic                         s1_nack_q;
  dc_tag_row_t                  tag_rdata;
  logic        [DcacheWays-1:0] tag_match;
  logic                         resp_valid_q;
  logic                         resp_valid_d;
  logic                         resp_src_q;
  resp_kind_t                   resp_kind_q;
  resp_kind_t                   resp_kind_d;
  dc_mshr_id_t                  resp_mshr_q;
  dc_bank_t                     resp_bank_q;

  wh_ram_1p #(
      .Width($bits(dc_tag_row_t)),
      .Depth(DcSets)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .en_i   (req_valid_i || tag_we_i),
      .we_i   (tag_we_i),
      .addr_i (tag_we_i ? tag_wset_i : req_paddr_i[DcOffsetBits+:DcIndexBits]),
      .wdata_i(tag_wdata_i),
      .rdata_o(tag_rdata)
  );

  // Tag compare
  always_comb begin
    for (int w = 0; w < DcacheWays; w++) begin
      tag_match[w] = s1_way_valid_i[w] && (tag_rdata[w] == s1_paddr_q[PAddrWidth-1-:DcTagBits]);
    end
  end

  always_comb begin
    s1_way_o = '0;
    for (int w = DcacheWays - 1; w >= 0; w--) begin
      if (tag_match[w]) begin
        s1_way_o = dc_way_t'(w);
      end
    end
  end

  assign s1_hit_o        = |tag_match;
  assign s1_valid_o      = s1_valid_q;
  assign s1_paddr_o      = s1_paddr_q;
  assign s1_src_o        = s1_src_q;
  assign s1_early_nack_o = s1_nack_q;

  // Response of the lookup
  always_comb begin
    resp_valid_d = s1_valid_q && !s1_kill_i;
    resp_kind_d  = '0;
    if (s1_nack_i) begin
      resp_kind_d.nack = 1'b1;
    end else if (s1_err_i) begin
      resp_kind_d.err = 1'b1;
      resp_kind_d.hit = 1'b1;
    end else if (s1_hit_o) begin
      resp_kind_d.hit = 1'b1;
    end else if (s1_miss_i) begin
      resp_kind_d.miss = 1'b1;
    end else begin
      resp_kind_d.nack = 1'b1;
    end
  end

  // Control state
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s1_valid_q   <= 1'b0;
      resp_valid_q <= 1'b0;
    end else begin
      s1_valid_q   <= req_valid_i;
      resp_valid_q <= resp_valid_d;
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      s1_paddr_q <= req_paddr_i;
      s1_src_q   <= req_src_i;
      s1_nack_q  <= req_nack_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      resp_src_q  <= s1_src_q;
      resp_kind_q <= resp_kind_d;
      resp_mshr_q <= s1_mshr_i;
      resp_bank_q <= s1_paddr_q[DcWordBits+:DcBankBits];
    end
  end

  assign resp_valid_o = resp_valid_q;
  assign resp_src_o   = resp_src_q;
  assign resp_hit_o   = resp_valid_q && resp_kind_q.hit;
  assign resp_miss_o  = resp_valid_q && resp_kind_q.miss;
  assign resp_nack_o  = resp_valid_q && resp_kind_q.nack;
  assign resp_err_o   = resp_valid_q && resp_kind_q.err;
  assign resp_mshr_o  = resp_mshr_q;
  assign resp_bank_o  = resp_bank_q;

endmodule
