// Data banks of the L1 data cache: DcBanks one-port RAMs, one 8-byte word of every line each,
// addressed by {set, way}, and the owner of each bank per cycle.
// Owner per cycle: the install engine (all banks), else the store port (the banks it
// reserved: one read, one write), else load pipe 0, else load pipe 1. The multiplexer selects
// use registered state only (the pipes' lookup stage and the store port's reservation); a
// pipe whose bank is taken is refused by wh_dcache. Pipe 1 reads with pipe 0's address when
// both hit the same word (wh_dcache refuses pipe 1 on two words of one bank). A prefetch in a
// pipe owns no bank.
// Latency: read data one cycle after the enable (bank_rdata_o, per bank, held until the next
// read of that bank).
module wh_dcache_banks
  import wh_pkg::*;
  import wh_dcache_pkg::*;
(
    input  logic                                  clk_i,
    // Install engine: line write or victim read of all banks
    input  logic                                  ins_busy_i,
    input  logic                                  ins_bank_we_i,
    input  dc_set_t                               ins_set_i,
    input  dc_way_t                               ins_way_i,
    input  dc_line_t                              fill_data_i,
    // Store port: reserved banks, one read and one write
    input  logic          [    DcBanks-1:0]       st_bank_busy_i,
    input  logic                                  st_bank_re_i,
    input  dc_bank_t                              st_bank_rd_i,
    input  dc_bank_addr_t                         st_bank_raddr_i,
    input  logic                                  st_bank_we_i,
    input  dc_bank_t                              st_bank_wr_i,
    input  dc_bank_addr_t                         st_bank_waddr_i,
    input  logic          [           63:0]       st_bank_wdata_i,
    // Load pipes, lookup stage
    input  logic          [DcLoadPipes-1:0]       s1_valid_i,
    input  logic          [DcLoadPipes-1:0]       s1_pf_i,          // the pipe holds a prefetch
    input  paddr_t        [DcLoadPipes-1:0]       s1_paddr_i,
    input  dc_way_t       [DcLoadPipes-1:0]       s1_way_i,
    input  logic          [DcLoadPipes-1:0]       s1_read_i,        // the pipe reads its word
    // Read data of every bank
    output logic          [    DcBanks-1:0][63:0] bank_rdata_o
);

  logic          [DcBanks-1:0]       bank_en;
  logic          [DcBanks-1:0]       bank_we;
  dc_bank_addr_t [DcBanks-1:0]       bank_addr;
  logic          [DcBanks-1:0][63:0] bank_wdata;

  if (DcLoadPipes != 2) begin : gen_pipe_check
    $error("wh_dcache_banks: the owner order is written for two load pipes");
  end

  for (genvar b = 0; b < DcBanks; b++) begin : gen_bank
    logic st_owns;
    logic st_writes;
    logic p0_owns;
    logic p1_owns;

    assign st_owns = st_bank_busy_i[b];
    assign st_writes = st_bank_we_i && (st_bank_wr_i == dc_bank_t'(b));
    assign p0_owns   = s1_valid_i[0] && !s1_pf_i[0] &&
                       (s1_paddr_i[0][DcWordBits+:DcBankBits] == dc_bank_t'(b));
    assign p1_owns   = s1_valid_i[1] && !s1_pf_i[1] &&
                       (s1_paddr_i[1][DcWordBits+:DcBankBits] == dc_bank_t'(b));

    always_comb begin
      bank_we[b]    = 1'b0;
      bank_wdata[b] = st_bank_wdata_i;
      if (ins_busy_i) begin
        bank_en[b]    = 1'b1;
        bank_we[b]    = ins_bank_we_i;
        bank_addr[b]  = {ins_set_i, ins_way_i};
        bank_wdata[b] = fill_data_i[64*b+:64];
      end else if (st_owns) begin
        bank_en[b]   = st_writes || (st_bank_re_i && (st_bank_rd_i == dc_bank_t'(b)));
        bank_we[b]   = st_writes;
        bank_addr[b] = st_writes ? st_bank_waddr_i : st_bank_raddr_i;
      end else if (p0_owns) begin
        bank_en[b]   = s1_read_i[0] || (p1_owns && s1_read_i[1]);
        bank_addr[b] = {s1_paddr_i[0][DcOffsetBits+:DcIndexBits], s1_way_i[0]};
      end else begin
        bank_en[b]   = p1_owns && s1_read_i[1];
        bank_addr[b] = {s1_paddr_i[1][DcOffsetBits+:DcIndexBits], s1_way_i[1]};
      end
    end

    wh_ram_1p #(
        .Width(64),
        .Depth(DcBankDepth)
    ) u_bank (
        .clk_i  (clk_i),
        .en_i   (bank_en[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata_o[b])
    );
  end

endmodule
