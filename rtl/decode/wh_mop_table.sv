// MOP pointer table: one entry per indexed fetch block, holding the mop_ptr_t of the
// instruction that starts at each parcel of the block ("Macro-op Scheduling and Execution"
// (Kim), section 6.3.5), with a partial tag, in one wh_ram_2p of MopTableEntries words (read
// port for fetch's lookup, write port for training); valid bits in flops.
// Lookup (wh_mop_lookup_if, served to fetch): `req_i` with any address of the block in cycle t;
// in t+1 `hit_o` (valid entry with a matching tag) and `ptrs_o`, zero without a hit. One lookup
// a cycle. Write: one whole entry a cycle; a request in the write cycle reads the old entry, a
// request in the next cycle the new one. `inval_i` (FENCE.I) clears every valid bit and makes
// the response in flight, or the one requested in that cycle, a miss.
module wh_mop_table
  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import wh_decode_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_i,
    // Lookup request (cycle t)
    input  logic      req_i,
    input  xlen_t     blk_pc_i,
    // Lookup response (cycle t+1)
    output logic      hit_o,
    output mop_ptrs_t ptrs_o,
    // Training write
    input  logic      wr_i,
    input  blk_t      wr_blk_i,
    input  mop_ptrs_t wr_ptrs_i,
    // Invalidation
    input  logic      inval_i
);

  typedef logic [MopIdxWidth-1:0] idx_t;
  typedef logic [MopTagWidth-1:0] tag_t;

  typedef struct packed {
    tag_t      tag;
    mop_ptrs_t ptrs;
  } entry_t;

  if (MopTableEntries < 4 || (MopTableEntries & (MopTableEntries - 1)) != 0) begin : gen_check
    $error("wh_mop_table: MopTableEntries must be a power of two of at least 4");
  end

  if ($bits(entry_t) != MopEntryWidth) begin : gen_width_check
    $error("wh_mop_table: entry layout differs from MopEntryWidth");
  end

  // Only the bits that index and tag an entry are used: the offset within the block selects
  // nothing (the whole entry is returned), and a match on fewer bits is harmless.
  blk_t req_blk;
  logic unused_pc_bits;
  assign req_blk        = blk_t'(blk_pc_i[BlkLsb+:BlkWidth]);
  assign unused_pc_bits = ^{blk_pc_i[XLEN-1:BlkLsb+BlkWidth], blk_pc_i[BlkLsb-1:0]};

  // Valid bits.
  logic [MopTableEntries-1:0] valid_q;
  logic [MopTableEntries-1:0] valid_d;

  always_comb begin
    valid_d = valid_q;
    if (wr_i) begin
      valid_d[wr_blk_i.idx] = 1'b1;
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

  // Array: a read and a write of the same word in one cycle return the old word, so the read
  // takes the valid bit as it was before that write.
  entry_t rd_entry;
  entry_t wr_entry;
  assign wr_entry = '{tag: wr_blk_i.tag, ptrs: wr_ptrs_i};

  wh_ram_2p #(
      .Width(MopEntryWidth),
      .Depth(MopTableEntries)
  ) i_ram (
      .clk_i  (clk_i),
      .re_i   (req_i),
      .raddr_i(req_blk.idx),
      .rdata_o(rd_entry),
      .we_i   (wr_i),
      .waddr_i(wr_blk_i.idx),
      .wdata_i(wr_entry)
  );

  // Registered request: the tag to compare and the valid bit at the time of the read.
  tag_t req_tag_q;
  logic rd_valid_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= req_i && valid_q[req_blk.idx] && !inval_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      req_tag_q <= req_blk.tag;
    end
  end

  // Response.
  assign hit_o  = rd_valid_q && !inval_i && (rd_entry.tag == req_tag_q);
  assign ptrs_o = hit_o ? rd_entry.ptrs : '0;

endmodule
