// Branch target buffer: BtbSets sets of BtbWays ways, one wh_ram_2p per way (read port for
// prediction, write port for training), valid bits in flops.
// Latency: a read with rd_en_i in cycle T presents every way's entry and its tag match in
// T+1; outputs hold while rd_en_i is low. A training write in T is seen by reads from T+1 (a
// read of the same entry in T returns the old contents). inv_en_i clears one valid bit; a write
// to the same entry in the same cycle wins.
module wh_fetch_btb
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_fetch_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_i,
    // Lookup (P0 address, P1 result)
    input  logic                     rd_en_i,
    input  xlen_t                    rd_pc_i,
    output logic       [BtbWays-1:0] match_o,     // valid and tag equal
    output btb_entry_t [BtbWays-1:0] entry_o,
    // Training write
    input  logic                     wr_en_i,
    input  btb_set_t                 wr_set_i,
    input  btb_way_t                 wr_way_i,
    input  btb_entry_t               wr_entry_i,
    // Invalidation of a wrong entry
    input  logic                     inv_en_i,
    input  btb_set_t                 inv_set_i,
    input  btb_way_t                 inv_way_i
);

  logic     [BtbSets-1:0][BtbWays-1:0] valid_q;
  btb_set_t                            rd_set;
  btb_set_t                            lk_set_q;
  btb_tag_t                            lk_tag_q;

  if ((BtbSets & (BtbSets - 1)) != 0) begin : gen_sets_check
    $error("wh_fetch_btb: BtbEntries / BtbWays must be a power of two");
  end
  if ($bits(btb_entry_t) != BtbEntryBits || BtbTagWidth < 8) begin : gen_entry_check
    $error("wh_fetch_btb: an entry must fill one 64-bit word with a tag of 8 bits or more");
  end

  assign rd_set = rd_pc_i[BlockOffWidth+:BtbSetWidth];

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      lk_set_q <= rd_set;
      lk_tag_q <= btb_tag(rd_pc_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= '0;
    end else begin
      if (inv_en_i) begin
        valid_q[inv_set_i][inv_way_i] <= 1'b0;
      end
      if (wr_en_i) begin
        valid_q[wr_set_i][wr_way_i] <= 1'b1;
      end
    end
  end

  for (genvar w = 0; w < BtbWays; w++) begin : gen_way
    wh_ram_2p #(
        .Width($bits(btb_entry_t)),
        .Depth(BtbSets)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (rd_en_i),
        .raddr_i(rd_set),
        .rdata_o(entry_o[w]),
        .we_i   (wr_en_i && (wr_way_i == btb_way_t'(w))),
        .waddr_i(wr_set_i),
        .wdata_i(wr_entry_i)
    );
    assign match_o[w] = valid_q[lk_set_q][w] && (entry_o[w].tag == lk_tag_q);
  end

  logic unused_pc;
  assign unused_pc = ^{rd_pc_i[XLEN-1:VaddrBits], rd_pc_i[BlockOffWidth-1:0]};

endmodule
