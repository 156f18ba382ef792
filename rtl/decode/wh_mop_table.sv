// MOP pointer table: one entry per fetch block, holding the mop_ptr_t of the instruction that
// starts at each parcel of the block ("Macro-op Scheduling and Execution" (Kim), section
// 6.3.5). Two banks in wh_ram_2p, selected by bit 0 of the block address, partial tags in the
// RAM words, valid bits in flops.
// Lookup latency 1: `lookup_blk_i` in cycle t-1 reads block b from one bank and block b+1 from
// the other; in cycle t each slot whose block is b or b+1 gets its parcel's pointer on
// `slot_ptr_o` (offset zero when there is none). Write: one whole entry a cycle, visible to
// lookups started in the next cycle. `inval_i` clears every valid bit (FENCE.I).
module wh_mop_table
  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import wh_decode_pkg::*;
#(
    parameter int unsigned Slots = DecodeWidth
) (
    input  logic                  clk_i,
    input  logic                  rst_i,
    // Lookup request (cycle t-1)
    input  logic                  lookup_i,
    input  blk_t                  lookup_blk_i,
    // Lookup response (cycle t)
    input  blk_t      [Slots-1:0] slot_blk_i,
    input  parcel_t   [Slots-1:0] slot_parcel_i,
    output mop_ptr_t  [Slots-1:0] slot_ptr_o,
    // Training write
    input  logic                  wr_i,
    input  blk_t                  wr_blk_i,
    input  mop_ptrs_t             wr_ptrs_i,
    // Invalidation
    input  logic                  inval_i
);

  typedef logic [MopIdxWidth-1:0] idx_t;
  typedef logic [MopTagWidth-1:0] tag_t;

  typedef struct packed {
    tag_t      tag;
    mop_ptrs_t ptrs;
  } entry_t;

  if (MopBanks != 2 || MopTableEntries < 4 || (MopTableEntries & (MopTableEntries - 1)) != 0)
  begin : gen_param_check
    $error("wh_mop_table: MopTableEntries must be a power of two of at least 4, two banks");
  end

  // Request: the bank of block b reads b, the other bank reads b+1.
  blk_t lookup_blk_next;
  idx_t [MopBanks-1:0] rd_idx;
  assign lookup_blk_next = blk_t'(lookup_blk_i + 1'b1);

  always_comb begin
    for (int unsigned k = 0; k < MopBanks; k++) begin
      rd_idx[k] = (lookup_blk_i.bank == k[0]) ? lookup_blk_i.idx : lookup_blk_next.idx;
    end
  end

  // Valid bits.
  logic [MopBanks-1:0][MopBankEntries-1:0] valid_q;
  logic [MopBanks-1:0][MopBankEntries-1:0] valid_d;

  always_comb begin
    valid_d = valid_q;
    if (wr_i) begin
      valid_d[wr_blk_i.bank][wr_blk_i.idx] = 1'b1;
    end
    if (inval_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // RAM banks.
  entry_t [MopBanks-1:0] rd_entry;
  entry_t                wr_entry;
  assign wr_entry = '{tag: wr_blk_i.tag, ptrs: wr_ptrs_i};

  for (genvar k = 0; k < MopBanks; k++) begin : gen_bank
    wh_ram_2p #(
        .Width(MopEntryWidth),
        .Depth(MopBankEntries)
    ) i_ram (
        .clk_i  (clk_i),
        .re_i   (lookup_i),
        .raddr_i(rd_idx[k]),
        .rdata_o(rd_entry[k]),
        .we_i   (wr_i && (wr_blk_i.bank == k[0])),
        .waddr_i(wr_blk_i.idx),
        .wdata_i(wr_entry)
    );
  end

  // Registered request state: the blocks read and the valid bits at the time of the read
  // (a write in the read cycle returns the old RAM word, so the old valid bit goes with it).
  blk_t                lookup_blk_q;
  blk_t                lookup_blk_next_q;
  logic [MopBanks-1:0] rd_valid_q;
  logic [MopBanks-1:0] rd_valid_d;

  always_comb begin
    for (int unsigned k = 0; k < MopBanks; k++) begin
      rd_valid_d[k] = lookup_i && valid_q[k][rd_idx[k]] && !inval_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= rd_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_i) begin
      lookup_blk_q      <= lookup_blk_i;
      lookup_blk_next_q <= lookup_blk_next;
    end
  end

  // Response: a hit needs the valid bit and the stored tag of the block read.
  logic [MopBanks-1:0] bank_hit;
  blk_t [MopBanks-1:0] bank_blk;

  always_comb begin
    for (int unsigned k = 0; k < MopBanks; k++) begin
      bank_blk[k] = (lookup_blk_q.bank == k[0]) ? lookup_blk_q : lookup_blk_next_q;
      bank_hit[k] = rd_valid_q[k] && (rd_entry[k].tag == bank_blk[k].tag);
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      slot_ptr_o[s] = '0;
      for (int unsigned k = 0; k < MopBanks; k++) begin
        if (bank_hit[k] && slot_blk_i[s] == bank_blk[k]) begin
          slot_ptr_o[s] = rd_entry[k].ptrs[slot_parcel_i[s]];
        end
      end
    end
  end

endmodule
