// Fetch unit local definitions: predictor table geometry and the fetch target queue records.
//
// A fetch block is 16 bytes (FetchParcels 16-bit parcels). The BTB records a control-flow
// instruction by its end slot, the parcel holding its last 16 bits. Virtual addresses are
// predicted on 39 bits (Sv39); a target above that range is mispredicted, never wrong.
package wh_fetch_pkg;

  import wh_cfg_pkg::*;
  import wh_pkg::*;

  localparam int unsigned VaddrBits = 39;
  localparam int unsigned BlockOffWidth = $clog2(FetchBlockBytes);
  localparam int unsigned SlotWidth = $clog2(FetchParcels);

  // BTB geometry
  localparam int unsigned BtbSets = BtbEntries / BtbWays;
  localparam int unsigned BtbSetWidth = $clog2(BtbSets);
  localparam int unsigned BtbWayWidth = (BtbWays > 1) ? $clog2(BtbWays) : 1;
  localparam int unsigned BtbTargetWidth = VaddrBits - 1;  // target bits [38:1]
  // An entry is one 64-bit RAM word (fakeregfile_128x64 at vision-host): a partial tag fills
  // what kind, end slot and target leave. A false match only mispredicts; decode or the
  // branch unit corrects it.
  localparam int unsigned BtbEntryBits = 64;
  localparam int unsigned BtbTagWidth = BtbEntryBits - $bits(
      br_kind_e
  ) - SlotWidth - BtbTargetWidth;
  localparam int unsigned BtbTagLsb = BlockOffWidth + BtbSetWidth;

  // Direction counters: BhtEntries 2-bit counters as rows of FetchParcels.
  localparam int unsigned BhtRows = BhtEntries / FetchParcels;
  localparam int unsigned BhtRowWidth = $clog2(BhtRows);
  localparam int unsigned GhistWidth = BhtRowWidth;
  // Rows packed in one counter RAM word: 128 words of 64 bits (fakeregfile_128x64) from 512
  // rows, 32 words of 32 bits (within fakeregfile_32x46) from fewer.
  localparam int unsigned BhtRowsPerWord = (BhtRows >= 512) ? BhtRows / 128 : BhtRows / 32;

  localparam int unsigned RasPtrWidth = $clog2(RasEntries);
  localparam int unsigned RasCntWidth = RasPtrWidth + 1;

  // Training records held until their branch retires (wh_fetch_train).
  localparam int unsigned TrainRecs = (FtqEntries > 16) ? 16 : FtqEntries;
  localparam int unsigned TrainRecWidth = $clog2(TrainRecs);
  localparam int unsigned OrdWidth = SlotWidth + 1;  // instructions of a block: 0..FetchParcels

  // Aligner: instructions cut from one block per cycle (a whole block of 16-bit instructions
  // at vision-host), and the fetch buffer that merges blocks towards decode.
  localparam int unsigned AlignWidth = (2 * FetchWidth < FetchParcels) ? 2 * FetchWidth :
                                       FetchParcels;
  localparam int unsigned IbufEntries = 2 * AlignWidth;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [GhistWidth-1:0] ghist_t;
  // Taken run: conditional and unconditional predicted-taken branches in a row (blocks with a
  // branch whose outcome was taken), saturating. A loop of up to 31 trips thus tells each
  // iteration from the others even where the history, all ones, cannot (run_hash).
  localparam int unsigned RunWidth = 5;
  typedef logic [RunWidth-1:0] run_t;
  typedef logic [RasPtrWidth-1:0] ras_ptr_t;
  typedef logic [RasCntWidth-1:0] ras_cnt_t;
  typedef logic [OrdWidth-1:0] ord_t;
  typedef logic [BtbWayWidth-1:0] btb_way_t;
  typedef logic [BtbTagWidth-1:0] btb_tag_t;
  typedef logic [BtbSetWidth-1:0] btb_set_t;
  typedef logic [1:0] bht_ctr_t;

  // FTQ pointer: {wrap, index}.
  typedef struct packed {
    logic     wrap;
    ftq_idx_t idx;
  } ftq_ptr_t;

  // One BTB entry as stored in the RAM (the valid bit is a flop).
  typedef struct packed {
    btb_tag_t                  tag;
    br_kind_e                  kind;
    slot_t                     slot;
    logic [BtbTargetWidth-1:0] target;
  } btb_entry_t;

  // State before a block, written when the block is allocated (P0). The return stack is
  // checkpointed as its top pointer, depth and top two entries, which a wrong path overwrites
  // after one or two pops; the repair writes them back.
  typedef struct packed {
    xlen_t                     pc;         // first instruction of the block (start offset [3:1])
    ghist_t                    ghist;      // global history before the block
    logic                      prev_br;    // the block before held a predicted branch
    run_t                      run;        // taken run before the block
    run_t                      run_prev;   // taken run before the block before
    ras_ptr_t                  ras_tos;    // return stack top slot before the block
    ras_cnt_t                  ras_cnt;    // return stack depth before the block
    logic [BtbTargetWidth-1:0] ras_top;    // return address at the top, bits [38:1]
    logic [BtbTargetWidth-1:0] ras_below;  // the entry below the top
  } ftq_start_t;

  // Prediction of a block, written in P1.
  typedef struct packed {
    logic                    taken;      // the block ends with a taken branch
    slot_t                   end_slot;   // taken slot, else the last parcel
    br_kind_e                kind;       // kind of the taken branch
    btb_way_t                way;        // BTB way of the taken branch
    xlen_t                   target;
    logic [FetchParcels-1:0] hit_slots;  // slots with a BTB hit in range
    logic [BtbWays-1:0]      way_match;  // valid and tag match, any slot
    slot_t [BtbWays-1:0]     way_slot;
  } ftq_pred_t;

  // Pre-decode of the delivered instructions, written by the aligner.
  typedef struct packed {
    logic [FetchParcels-1:0] start32;     // a 32-bit instruction starts in this parcel
    logic [FetchParcels-1:0] ends;        // a delivered instruction ends in this parcel
    logic                    closed;      // the aligner has cut the whole block
    logic                    call_valid;
    slot_t                   call_end;    // end slot of the first call delivered
  } ftq_decode_t;

  // A resolved branch waiting for its retirement to train the predictor: the BTB and counter
  // writes, computed from its FTQ entry when the resolution arrives, and the instruction's
  // place (FTQ entry and ordinal among the entry's delivered instructions).
  typedef struct packed {
    ftq_ptr_t               ptr;
    ord_t                   ord;
    logic                   btb_we;     // write the BTB (taken, and new or mispredicted)
    btb_set_t               set;
    logic                   same;       // a way of the set already holds this branch
    btb_way_t               same_way;
    logic [BtbWays-1:0]     way_match;  // ways holding branches of the block
    btb_entry_t             entry;
    logic                   bht_we;     // conditional branch: train its counter
    logic [BhtRowWidth-1:0] row;
    logic                   taken;
  } train_rec_t;

  // Redirect selected for this cycle.
  typedef struct packed {
    logic     valid;
    xlen_t    pc;
    ftq_idx_t ftq_idx;
    logic     taken;
    br_kind_e kind;
    logic     keep_ibuf;  // self-redirect: instructions already buffered are older and stay
  } redirect_t;

  // Partial BTB tag of a block: the address bits above the set index, with the bits beyond the
  // tag width folded in by XOR, over the 39-bit virtual address.
  function automatic logic [BtbTagWidth-1:0] btb_tag(xlen_t pc);
    logic [BtbTagWidth-1:0] t;
    t = '0;
    for (int unsigned i = BtbTagLsb; i < VaddrBits; i++) begin
      t[(i-BtbTagLsb)%BtbTagWidth] ^= pc[i];
    end
    return t;
  endfunction

  // Direction counter row of a block: its address bits XOR the history. The history term
  // always has the outcome of the block before in bit 0 (0 when that block held no predicted
  // branch, so ghist was not shifted). In the prediction loop that bit is known only late
  // (the previous block's P1 result); bit 0 of the row is a word select bit, which the
  // counter table registers and applies after its RAM read, so the RAM address takes only
  // registered history (the history lagged by one block).
  // blk_bits: the block address bits [BlockOffWidth+BhtRowWidth-1:BlockOffWidth].
  function automatic logic [BhtRowWidth-1:0] bht_row(logic [BhtRowWidth-1:0] blk_bits,
                                                     ghist_t ghist, logic prev_br);
    ghist_t h;
    h = prev_br ? ghist : {ghist[GhistWidth-2:0], 1'b0};
    return blk_bits ^ h;
  endfunction

  // Term of the taken run in the counter row: the run in the upper row bits once it is longer
  // than the history term shows (GhistWidth - 1 bits of the lagged history are all ones),
  // else 0, so that a row of branchy code stays the plain gshare row. Bit 0 stays clear.
  localparam int unsigned RunShift = BhtRowWidth - RunWidth;
  function automatic logic [BhtRowWidth-1:0] run_hash(run_t r);
    return (r >= run_t'(GhistWidth - 1)) ? {r, {RunShift{1'b0}}} : '0;
  endfunction

  // The taken run after a block with a predicted branch.
  function automatic run_t run_next(run_t r, logic taken);
    run_t n;
    if (!taken) begin
      n = '0;
    end else if (r == '1) begin
      n = r;
    end else begin
      n = r + 1'b1;
    end
    return n;
  endfunction

  function automatic xlen_t sext_vaddr(logic [VaddrBits-1:0] va);
    return {{(XLEN - VaddrBits) {va[VaddrBits-1]}}, va};
  endfunction

  function automatic ftq_ptr_t ftq_ptr_inc(ftq_ptr_t p);
    ftq_ptr_t r;
    if (p.idx == ftq_idx_t'(FtqEntries - 1)) begin
      r.idx  = '0;
      r.wrap = !p.wrap;
    end else begin
      r.idx  = p.idx + 1'b1;
      r.wrap = p.wrap;
    end
    return r;
  endfunction

endpackage
