// Rename to scheduler: up to DecodeWidth issue-queue entries a cycle (a pair is one entry).
// The scheduler raises `ready` when DecodeWidth entries are free; rename writes only then.
// Source ready bits already include the wakeups broadcast in the dispatch cycle.
//
// Pairs across rename groups ("Macro-op Scheduling and Execution", section 6.3): an entry
// dispatched in cycle C with `tail_pending` is a pair's head whose tail is in the next group.
// In C+1 the entry is not selectable, and rename either attaches the tail to it
// (`attach_valid` at index s, where s is the dispatch slot the head had in C) or does not, in
// which case the entry issues as a single op from C+2 on. An attached tail brings its
// payload and at most one external source, written into source 2 of the entry (the head's
// sources use 0 and 1); the entry becomes a pair and keeps its dst_tag (the head's register).
// Attach writes are taken whenever they are presented (they need no free entry), in the
// same cycle as that cycle's dispatch, and not in a cycle with a kill or a flush.
interface wh_dispatch_if;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  logic         [DecodeWidth-1:0] valid;
  iq_dispatch_t [DecodeWidth-1:0] entry;
  logic                           ready;

  logic         [DecodeWidth-1:0] attach_valid;
  exec_uop_t    [DecodeWidth-1:0] attach_tail;
  logic         [DecodeWidth-1:0] attach_src_valid;
  preg_t        [DecodeWidth-1:0] attach_src_tag;
  logic         [DecodeWidth-1:0] attach_src_ready;

  modport rename(
      output valid,
      output entry,
      input ready,
      output attach_valid,
      output attach_tail,
      output attach_src_valid,
      output attach_src_tag,
      output attach_src_ready
  );
  modport sched(
      input valid,
      input entry,
      output ready,
      input attach_valid,
      input attach_tail,
      input attach_src_valid,
      input attach_src_tag,
      input attach_src_ready
  );
endinterface
