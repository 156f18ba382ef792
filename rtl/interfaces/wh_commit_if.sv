// ROB retirement, up to CommitWidth instructions a cycle in program order from slot 0.
// Rename frees old_preg and updates the committed map; it frees the checkpoint of a retiring
// branch. The LSU retires loads and marks stores committed (written to the cache afterwards).
// Fetch frees FTQ entries older than the retiring instruction's. `head_id` is the oldest
// instruction in flight, for operations the LSU performs only when they are oldest.
// Timing: every field is driven from flops of the ROB. `valid` and the per-slot fields carry
// the retirements the ROB decided in the previous cycle, so they arrive in the same cycle as
// a flush_all that follows them; `head_id`/`head_valid` name the oldest instruction at the
// end of the previous cycle (a consumer sees a new head one cycle after it became the head,
// which only delays, never advances, an operation that waits to be oldest).
interface wh_commit_if;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  logic     [CommitWidth-1:0] valid;
  logic     [CommitWidth-1:0] rd_valid;
  areg_t    [CommitWidth-1:0] rd;
  preg_t    [CommitWidth-1:0] rd_preg;
  preg_t    [CommitWidth-1:0] old_preg;
  logic     [CommitWidth-1:0] has_ckpt;
  ckpt_t    [CommitWidth-1:0] ckpt;
  logic     [CommitWidth-1:0] is_load;
  logic     [CommitWidth-1:0] is_store;
  ftq_idx_t [CommitWidth-1:0] ftq_idx;
  rob_id_t                    head_id;
  logic                       head_valid;

  modport rob(
      output valid,
      output rd_valid,
      output rd,
      output rd_preg,
      output old_preg,
      output has_ckpt,
      output ckpt,
      output is_load,
      output is_store,
      output ftq_idx,
      output head_id,
      output head_valid
  );
  modport sink(
      input valid,
      input rd_valid,
      input rd,
      input rd_preg,
      input old_preg,
      input has_ckpt,
      input ckpt,
      input is_load,
      input is_store,
      input ftq_idx,
      input head_id,
      input head_valid
  );
endinterface
