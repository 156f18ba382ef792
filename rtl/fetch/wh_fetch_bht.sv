// gshare direction counters: BhtRows rows of FetchParcels 2-bit counters, packed BhtRowsPerWord
// rows to a RAM word so the table takes one 1R1W macro shape (vision-host 128 x 64 bits,
// bringup-min 32 x 32 bits). A prediction copy serves the lookup; a training copy is read by
// training, which writes a whole word (read-modify-write) into both copies.
// Latency: a read with rd_en_i in T presents the row's counters in T+1 (the word's row is
// selected after the RAM); they hold while rd_en_i is low. A training update in T reads its
// word in T and writes it, with the counter incremented or decremented, into both copies at
// the end of T+1; an update of the same word in T+1 takes the word written then (forwarded),
// so back-to-back updates all count. After reset the words are written with weakly
// not-taken, one word per cycle; ready_o is low until that sweep ends, and training updates
// are dropped during it.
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
    // Training update: the outcome of the conditional branch whose counter this is
    input  logic                        upd_en_i,
    input  logic     [ BhtRowWidth-1:0] upd_row_i,
    input  slot_t                       upd_slot_i,
    input  logic                        upd_taken_i
);

  localparam int unsigned SelWidth = $clog2(BhtRowsPerWord);
  localparam int unsigned WordAddrWidth = BhtRowWidth - SelWidth;

  typedef logic [WordAddrWidth-1:0] waddr_t;
  typedef logic [SelWidth-1:0] sel_t;
  typedef bht_ctr_t [BhtRowsPerWord-1:0][FetchParcels-1:0] word_t;

  localparam bht_ctr_t WeakNotTaken = 2'b01;

  if (BhtRowsPerWord < 2 || (BhtRowsPerWord & (BhtRowsPerWord - 1)) != 0 ||
      BhtRows < 2 * BhtRowsPerWord) begin : gen_shape_check
    $error("wh_fetch_bht: BhtRowsPerWord must be a power of two >= 2, BhtRows / it >= 2");
  end

  logic init_q;  // sweep in progress
  waddr_t init_addr_q;
  // Lookup: row of the word read
  sel_t rd_sel_q;
  word_t pred_word;
  // Update in its write stage (read last cycle)
  logic wr_valid_q;
  waddr_t wr_addr_q;
  sel_t wr_sel_q;
  slot_t wr_slot_q;
  logic wr_taken_q;
  // Write of the previous cycle, for forwarding
  logic fw_valid_q;
  waddr_t fw_addr_q;
  word_t fw_word_q;
  word_t train_word;
  word_t base_word;
  word_t new_word;
  word_t init_word;
  bht_ctr_t old_ctr;
  bht_ctr_t new_ctr;
  logic wr_en;
  logic ram_we;
  waddr_t ram_waddr;
  word_t ram_wdata;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == waddr_t'(BhtRows / BhtRowsPerWord - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign ready_o = !init_q;

  // Lookup: the row within the word is selected from the registered row bits.
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_sel_q <= rd_row_i[SelWidth-1:0];
    end
  end

  assign ctr_o = pred_word[rd_sel_q];

  // Read stage to write stage
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wr_valid_q <= 1'b0;
      fw_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= upd_en_i && !init_q;
      fw_valid_q <= wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_en_i) begin
      wr_addr_q  <= upd_row_i[BhtRowWidth-1:SelWidth];
      wr_sel_q   <= upd_row_i[SelWidth-1:0];
      wr_slot_q  <= upd_slot_i;
      wr_taken_q <= upd_taken_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en) begin
      fw_addr_q <= wr_addr_q;
      fw_word_q <= new_word;
    end
  end

  // The RAM read of this update did not see the previous cycle's write of the same word.
  assign base_word = (fw_valid_q && (fw_addr_q == wr_addr_q)) ? fw_word_q : train_word;
  assign old_ctr   = base_word[wr_sel_q][wr_slot_q];

  always_comb begin
    new_ctr = old_ctr;
    if (wr_taken_q && (old_ctr != 2'b11)) begin
      new_ctr = old_ctr + 1'b1;
    end else if (!wr_taken_q && (old_ctr != 2'b00)) begin
      new_ctr = old_ctr - 1'b1;
    end
  end

  always_comb begin
    new_word                      = base_word;
    new_word[wr_sel_q][wr_slot_q] = new_ctr;
  end

  always_comb begin
    for (int r = 0; r < BhtRowsPerWord; r++) begin
      for (int s = 0; s < FetchParcels; s++) begin
        init_word[r][s] = WeakNotTaken;
      end
    end
  end

  assign wr_en     = wr_valid_q && !init_q;
  assign ram_we    = init_q || wr_en;
  assign ram_waddr = init_q ? init_addr_q : wr_addr_q;
  assign ram_wdata = init_q ? init_word : new_word;

  wh_ram_2p #(
      .Width($bits(word_t)),
      .Depth(BhtRows / BhtRowsPerWord)
  ) u_pred_ram (
      .clk_i  (clk_i),
      .re_i   (rd_en_i),
      .raddr_i(rd_row_i[BhtRowWidth-1:SelWidth]),
      .rdata_o(pred_word),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  wh_ram_2p #(
      .Width($bits(word_t)),
      .Depth(BhtRows / BhtRowsPerWord)
  ) u_train_ram (
      .clk_i  (clk_i),
      .re_i   (upd_en_i),
      .raddr_i(upd_row_i[BhtRowWidth-1:SelWidth]),
      .rdata_o(train_word),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

endmodule
