// One issue-queue entry of the scheduler bench: what was dispatched and what happened to it.
class sched_op;
  int unsigned uid;
  iq_dispatch_t ent;  // dispatched entry (sources, destination, payload)
  int pclass;  // CLS_* below
  int bcast;  // BC_* below
  bit is_div;
  bit st_pair;  // pair whose tail is a store
  // Plain store: its address part (source 0) and data part (source 1) issue apart
  bit split;
  bit sta_done;
  bit std_done;
  bit sta_issued;  // seen by execution
  bit std_issued;
  rob_id_t last_rob_id;  // tail's identifier for a pair, else the head's
  longint disp_cycle = -1;
  longint sel_cycle = -1;
  int sel_port = -1;
  bit killed;
  // Load shadow: held after a select in a shadow until free_cycle (end of cycle), or, when a
  // cancel squashes the select, until held_until; issues seen by execution
  longint free_cycle = -1;
  longint held_until = -1;
  int unsigned n_issued;
  // Dispatch slot and steering (ALU-class and load entries: 0 ALU0/MEM0, 1 ALU1/MEM1, 2 BRU)
  int slot;
  int steer;
  // Head whose tail is attached in the cycle after dispatch (or never); cycle of the attach
  bit tail_pending;
  longint attach_cycle = -1;
  longint src_wr_cycle[IqSources];  // cycle each source was written (dispatch, attach)
  // Branch masks: current (bits resolved so far removed), head's and tail's; checkpoint owned
  br_mask_t cur_mask;
  br_mask_t cur_tmask;
  int ckpt = -1;
  rob_id_t br_rob_id;  // the owning branch instruction (head, or a pair's tail)
  bit resolved;

  function new(int unsigned uid);
    this.uid = uid;
  endfunction

  function string describe();
    return $sformatf(
        "op%0d(rob %0d:%0d cls %0d div %0d pair %0d dst %0d/%0d)",
        uid,
        ent.head.rob_id.wrap,
        ent.head.rob_id.idx,
        pclass,
        is_div,
        ent.is_pair,
        ent.dst_valid,
        ent.dst_tag
    );
  endfunction
endclass
