// Decode-unit definitions: MOP pointer table geometry and the record the MOP detector keeps
// for each decoded instruction.
//
// The table has one entry per indexed fetch block, read for one block a cycle. Only the
// block-address bits that select and tag an entry are carried (blk_t); a false match on the
// untracked bits only makes formation check a pointer that its re-verification then rejects or
// accepts on its own merits.
package wh_decode_pkg;

  import wh_cfg_pkg::*;
  import wh_pkg::*;

  localparam int unsigned MopIdxWidth = $clog2(MopTableEntries);
  localparam int unsigned MopTagWidth = 10;
  localparam int unsigned MopPtrWidth = $bits(mop_ptr_t);
  localparam int unsigned ParcelIdxWidth = $clog2(FetchParcels);
  localparam int unsigned BlkOffsetWidth = $clog2(FetchBlockBytes);
  // Tracked block-address bits: index, tag (from the least significant end).
  localparam int unsigned BlkWidth = MopIdxWidth + MopTagWidth;
  localparam int unsigned MopEntryWidth = MopTagWidth + FetchParcels * MopPtrWidth;
  // Distance to a producer inside the scope: 1..MopScope-1, zero for none.
  localparam int unsigned DistWidth = MopOffsetWidth;

  // Tracked block-address bits, least significant first: index, partial tag.
  typedef struct packed {
    logic [MopTagWidth-1:0] tag;
    logic [MopIdxWidth-1:0] idx;
  } blk_t;

  typedef logic [ParcelIdxWidth-1:0] parcel_t;
  typedef logic [DistWidth-1:0] dist_t;
  typedef mop_ptr_t [FetchParcels-1:0] mop_ptrs_t;

  // Bit positions of the tracked block bits and of the parcel index in a pc.
  localparam int unsigned BlkLsb = BlkOffsetWidth;
  localparam int unsigned ParcelLsb = 1;

  // Detector record of one decoded instruction.
  typedef struct packed {
    blk_t    blk;
    parcel_t parcel;
    areg_t   rd;
    logic    rd_valid;
    areg_t   rs1;
    logic    rs1_valid;
    areg_t   rs2;
    logic    rs2_valid;
    logic    head_cand;  // single-cycle ALU op with a destination
    logic    tail_any;   // ALU op or conditional branch: either source may link
    logic    tail_st;    // store: only the base (rs1) may link
    logic    long_lat;   // result from memory, multiplier or divider
    logic    taken;      // taken control transfer on the decoded path
    logic    ckpt_br;    // conditional branch or JALR: rename forms no pair across it
    logic    brk;        // serialising or excepting: no pair spans it
  } det_rec_t;

  // Record with the dependence stage's results.
  typedef struct packed {
    det_rec_t rec;
    dist_t    d1;     // distance to the producer of rs1, zero if none in scope
    logic     long1;
    dist_t    d2;
    logic     long2;
  } det_ent_t;

endpackage
