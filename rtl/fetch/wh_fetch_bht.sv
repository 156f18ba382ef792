// gshare direction counters: BhtRows rows of FetchParcels 2-bit counters, one wh_ram_2p bank
// per parcel so a training write changes one counter.
// Latency: a read with rd_en_i in T presents the row's counters in T+1; they hold while
// rd_en_i is low. After reset the banks are written with weakly not-taken, one row per cycle;
// ready_o is low until that sweep ends, and training writes are dropped during it.
module wh_fetch_bht
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_fetch_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_i,
    // Lookup
    input  logic                        rd_en_i,
    input  logic     [ BhtRowWidth-1:0] rd_row_i,
    output bht_ctr_t [FetchParcels-1:0] ctr_o,
    output logic                        ready_o,
    // Training write
    input  logic                        wr_en_i,
    input  logic     [ BhtRowWidth-1:0] wr_row_i,
    input  slot_t                       wr_slot_i,
    input  bht_ctr_t                    wr_ctr_i
);

  localparam bht_ctr_t WeakNotTaken = 2'b01;

  logic                   init_q;  // sweep in progress
  logic [BhtRowWidth-1:0] init_row_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      init_q     <= 1'b1;
      init_row_q <= '0;
    end else if (init_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == BhtRowWidth'(BhtRows - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign ready_o = !init_q;

  for (genvar b = 0; b < FetchParcels; b++) begin : gen_bank
    logic bank_we;
    assign bank_we = init_q || (wr_en_i && (wr_slot_i == slot_t'(b)));
    wh_ram_2p #(
        .Width($bits(bht_ctr_t)),
        .Depth(BhtRows)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (rd_en_i),
        .raddr_i(rd_row_i),
        .rdata_o(ctr_o[b]),
        .we_i   (bank_we),
        .waddr_i(init_q ? init_row_q : wr_row_i),
        .wdata_i(init_q ? WeakNotTaken : wr_ctr_i)
    );
  end

endmodule
