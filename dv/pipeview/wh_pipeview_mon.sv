// Pipeline-view monitor, bound into wh_core (wh_pipeview_bind.sv): with +pipeview=<file> it
// writes a Kanata (version 0004) log for the Konata viewer, one record per instruction with
// the stages F (offered by fetch), D (taken by decode), Rn (on decode's output to rename), Ds
// (written into the ROB and the issue queue), Is (register read, the cycle after select),
// X (execute: Is + 1, a pair's tail Is + 2), Cp (completion report), Cm (retirement), and
// its end: retire, or flush by a branch kill, a full flush or a decode redirect. Before
// rename an instruction is known by its fetch order (sequence number and pc), from rename on
// by its ROB identifier; the two are matched at rename in program order, by pc and bits.
// A macro-op pair is labelled "pair head"/"pair tail" and carries a dependency from head to
// tail. Inputs only; without the plusarg it does nothing. No latency; no handshakes.
module wh_pipeview_mon
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    parameter int unsigned ExecReports = 4,  // completion ports of the execute unit
    parameter int unsigned LsuReports  = 3   // completion ports of the load-store unit
) (
    input logic                           clk_i,
    input logic                           rst_i,
    // Fetch to decode
    input logic         [ FetchWidth-1:0] fetch_valid_i,
    input fetch_slot_t  [ FetchWidth-1:0] fetch_slot_i,
    input logic                           fetch_ready_i,
    // Decode to rename
    input logic         [DecodeWidth-1:0] decode_valid_i,
    input uop_t         [DecodeWidth-1:0] decode_uop_i,
    input logic                           decode_ready_i,
    input logic                           decode_redirect_i,
    // Rename to ROB and issue queue
    input logic         [DecodeWidth-1:0] rob_alloc_valid_i,
    input rob_alloc_t   [DecodeWidth-1:0] rob_alloc_entry_i,
    input rob_id_t                        rob_alloc_tail_id_i,
    input logic         [DecodeWidth-1:0] dispatch_valid_i,
    input iq_dispatch_t [DecodeWidth-1:0] dispatch_entry_i,
    // Scheduler to execute
    input logic         [ IssuePorts-1:0] issue_valid_i,
    input exec_uop_t    [ IssuePorts-1:0] issue_uop_i,
    input logic         [            1:0] issue_is_pair_i,
    input exec_uop_t    [            1:0] issue_tail_i,
    // Completion reports to the ROB
    input complete_t    [ExecReports-1:0] exec_complete_i,
    input complete_t    [ LsuReports-1:0] lsu_complete_i,
    // Retirement and kills
    input logic         [CommitWidth-1:0] commit_valid_i,
    input rob_id_t                        commit_head_id_i,
    input logic                           br_kill_i,
    input rob_id_t                        br_rob_id_i,
    input logic                           flush_all_i
);

  if (ExecReports == 0 || LsuReports == 0) begin : gen_param_check
    $error("wh_pipeview_mon: ExecReports and LsuReports must be at least 1");
  end

  localparam int unsigned NumComplete = ExecReports + LsuReports;
  localparam int unsigned NoRecord = 0;  // Kanata identifiers start at 1 here

  typedef struct {
    longint unsigned seq;        // fetch order
    xlen_t           pc;
    logic [31:0]     instr;
    bit              completed;
  } record_t;

  typedef struct {
    int unsigned     id;
    rob_id_t         rob_id;
    longint unsigned due;
  } exec_event_t;

  int fd = 0;
  string path;
  longint unsigned cycle = 0;
  longint unsigned last_cycle = 0;
  bit started = 0;
  int unsigned next_id = 1;
  longint unsigned next_seq = 0;
  longint unsigned retire_serial = 0;
  longint unsigned n_retired = 0;
  longint unsigned n_flushed = 0;
  longint unsigned n_pairs = 0;
  longint unsigned n_anomalies = 0;
  record_t recs[int unsigned];
  int unsigned offer[FetchWidth];
  logic [FetchWidth-1:0] offer_valid = '0;
  xlen_t offer_pc;
  int unsigned fetched_q[$];  // taken by decode, not yet on its output
  int unsigned decoded_q[$];  // on decode's output, not yet renamed
  int unsigned rob_map[RobEntries];  // NoRecord when the entry is free
  rob_id_t rob_ids[RobEntries];  // identifier of each live entry
  int unsigned retire_q[$];  // retired this cycle, ended in the next one
  exec_event_t exec_q[$];
  bit prev_dec_any = 0;
  bit prev_dec_ready = 0;
  bit prev_kill = 0;

  initial begin
    if ($value$plusargs("pipeview=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "wh_pipeview_mon: cannot open %s", path);
      $fdisplay(fd, "Kanata\t0004");
    end
    for (int i = 0; i < RobEntries; i++) rob_map[i] = NoRecord;
  end

  // Kanata lines are written in cycle order: a cycle line precedes the first command of a cycle.
  function automatic void emit(string line);
    if (!started) begin
      $fdisplay(fd, "C=\t%0d", cycle);
      started = 1;
    end else if (cycle != last_cycle) begin
      $fdisplay(fd, "C\t%0d", cycle - last_cycle);
    end
    last_cycle = cycle;
    $fdisplay(fd, "%s", line);
  endfunction

  function automatic void stage(int unsigned id, string name);
    emit($sformatf("S\t%0d\t0\t%s", id, name));
  endfunction

  function automatic int unsigned create(xlen_t pc, logic [31:0] instr, logic is_rvc);
    int unsigned id = next_id;
    next_id++;
    recs[id] = '{seq: next_seq, pc: pc, instr: instr, completed: 0};
    next_seq++;
    emit($sformatf("I\t%0d\t%0d\t0", id, recs[id].seq));
    if (is_rvc) emit($sformatf("L\t%0d\t0\t%h: %h", id, pc, instr[15:0]));
    else emit($sformatf("L\t%0d\t0\t%h: %h", id, pc, instr));
    return id;
  endfunction

  function automatic void close_record(int unsigned id, bit flushed, string why);
    if (flushed) begin
      emit($sformatf("L\t%0d\t1\tflushed: %s", id, why));
      emit($sformatf("R\t%0d\t%0d\t1", id, retire_serial));
      n_flushed++;
    end else begin
      emit($sformatf("R\t%0d\t%0d\t0", id, retire_serial));
      retire_serial++;
      n_retired++;
    end
    recs.delete(id);
  endfunction

  function automatic void flush_queue(ref int unsigned q[$], input string why);
    foreach (q[i]) close_record(q[i], 1, why);
    q.delete();
  endfunction

  function automatic void flush_offer(string why);
    for (int s = 0; s < FetchWidth; s++) begin
      if (offer_valid[s]) close_record(offer[s], 1, why);
    end
    offer_valid = '0;
  endfunction

  function automatic int unsigned rob_idx(rob_id_t id, int unsigned off);
    int unsigned sum = int'(id.idx) + off;
    return (sum >= RobEntries) ? sum - RobEntries : sum;
  endfunction

  function automatic void anomaly(string what);
    n_anomalies++;
    if (n_anomalies <= 10) $display("PIPEVIEW anomaly at cycle %0d: %s", cycle, what);
  endfunction

  // Live record of a ROB identifier, checked against a pc when one is given.
  function automatic int unsigned lookup(rob_id_t rob_id, bit check_pc, xlen_t pc);
    int unsigned id = rob_map[rob_id.idx];
    if (id == NoRecord) return NoRecord;
    if (check_pc && recs[id].pc != pc) begin
      anomaly($sformatf("ROB %0d holds pc %h, the port carries %h", rob_id.idx, recs[id].pc, pc));
    end
    return id;
  endfunction

  // The commit broadcast shows the retirements decided in the previous cycle, from the head
  // the commit port named then.
  rob_id_t commit_head_prev;

  // Retirements of this cycle and flushes (a full flush after this cycle's retirements).
  function automatic void do_commit_and_kill();
    foreach (retire_q[i]) close_record(retire_q[i], 0, "");
    retire_q.delete();
    for (int k = 0; k < CommitWidth; k++) begin
      if (commit_valid_i[k]) begin
        int unsigned idx = rob_idx(commit_head_prev, k);
        if (rob_map[idx] == NoRecord) begin
          anomaly($sformatf("retirement of ROB %0d without a record", idx));
        end else begin
          stage(rob_map[idx], "Cm");
          retire_q.push_back(rob_map[idx]);
          rob_map[idx] = NoRecord;
        end
      end
    end
    if (flush_all_i || br_kill_i) begin
      for (int i = 0; i < RobEntries; i++) begin
        if (rob_map[i] != NoRecord && (flush_all_i || rob_younger(rob_ids[i], br_rob_id_i))) begin
          close_record(rob_map[i], 1, flush_all_i ? "full flush" : "branch kill");
          rob_map[i] = NoRecord;
        end
      end
    end
  endfunction

  function automatic void do_issue_and_complete();
    complete_t reports[NumComplete];
    for (int p = 0; p < ExecReports; p++) reports[p] = exec_complete_i[p];
    for (int p = 0; p < LsuReports; p++) reports[ExecReports+p] = lsu_complete_i[p];
    for (int p = 0; p < NumComplete; p++) begin
      if (reports[p].valid) begin
        int unsigned id = lookup(reports[p].rob_id, 0, '0);
        if (id != NoRecord && !recs[id].completed) begin
          recs[id].completed = 1;
          stage(id, "Cp");
        end
      end
    end
    for (int p = 0; p < IssuePorts; p++) begin
      if (issue_valid_i[p]) begin
        int unsigned id = lookup(issue_uop_i[p].rob_id, 1, issue_uop_i[p].pc);
        if (id != NoRecord) begin
          stage(id, "Is");
          exec_q.push_back('{id: id, rob_id: issue_uop_i[p].rob_id, due: cycle + 1});
        end
        if (p < 2 && issue_is_pair_i[p]) begin
          id = lookup(issue_tail_i[p].rob_id, 1, issue_tail_i[p].pc);
          if (id != NoRecord) begin
            stage(id, "Is");
            exec_q.push_back('{id: id, rob_id: issue_tail_i[p].rob_id, due: cycle + 2});
          end
        end
      end
    end
  endfunction

  // Execute stages due this cycle, for operations still in flight.
  function automatic void do_execute();
    exec_event_t keep[$];
    foreach (exec_q[i]) begin
      if (exec_q[i].due > cycle) keep.push_back(exec_q[i]);
      else if (rob_map[exec_q[i].rob_id.idx] == exec_q[i].id) stage(exec_q[i].id, "X");
    end
    exec_q = keep;
  endfunction

  // A new group on decode's output (the register is loaded after a take, a kill or an empty
  // cycle); each slot is the oldest fetched record with its pc.
  function automatic void do_decode_out();
    if (decode_valid_i == '0 || !(!prev_dec_any || prev_dec_ready || prev_kill)) return;
    for (int s = 0; s < DecodeWidth; s++) begin
      if (decode_valid_i[s]) begin
        int unsigned id = NoRecord;
        while (fetched_q.size() != 0 && id == NoRecord) begin
          int unsigned head = fetched_q.pop_front();
          if (recs[head].pc == decode_uop_i[s].pc) id = head;
          else close_record(head, 1, "dropped by decode");
        end
        if (id == NoRecord) begin
          anomaly($sformatf("decode output pc %h without a fetched record", decode_uop_i[s].pc));
          id = create(decode_uop_i[s].pc, decode_uop_i[s].instr, decode_uop_i[s].is_rvc);
        end
        stage(id, "Rn");
        decoded_q.push_back(id);
      end
    end
  endfunction

  // Rename writes the ROB (one entry per instruction) and the issue queue (one per pair).
  function automatic void do_rename();
    int unsigned off = 0;
    if (br_kill_i || flush_all_i) return;
    for (int s = 0; s < DecodeWidth; s++) begin
      if (rob_alloc_valid_i[s]) begin
        int unsigned id = NoRecord;
        int unsigned idx = rob_idx(rob_alloc_tail_id_i, off);
        rob_alloc_t  e = rob_alloc_entry_i[s];
        if (decoded_q.size() != 0 && recs[decoded_q[0]].pc == e.pc &&
            recs[decoded_q[0]].instr == e.instr) begin
          id = decoded_q.pop_front();
        end else begin
          anomaly($sformatf("rename of pc %h out of decode order", e.pc));
          id = create(e.pc, e.instr, e.is_rvc);
        end
        if (rob_map[idx] != NoRecord) anomaly($sformatf("ROB %0d allocated twice", idx));
        rob_map[idx] = id;
        rob_ids[idx].idx = RobIdxWidth'(idx);
        rob_ids[idx].wrap = (int'(rob_alloc_tail_id_i.idx) + off >= RobEntries) ?
            !rob_alloc_tail_id_i.wrap : rob_alloc_tail_id_i.wrap;
        emit($sformatf("L\t%0d\t1\trob %0d", id, idx));
        stage(id, "Ds");
        off++;
      end
    end
    for (int s = 0; s < DecodeWidth; s++) begin
      if (dispatch_valid_i[s] && dispatch_entry_i[s].is_pair) begin
        int unsigned head = lookup(dispatch_entry_i[s].head.rob_id, 1, dispatch_entry_i[s].head.pc);
        int unsigned tail = lookup(dispatch_entry_i[s].tail.rob_id, 1, dispatch_entry_i[s].tail.pc);
        if (head != NoRecord && tail != NoRecord) begin
          emit($sformatf("L\t%0d\t0\t pair head", head));
          emit($sformatf("L\t%0d\t0\t pair tail", tail));
          emit($sformatf("W\t%0d\t%0d\t0", tail, head));
          n_pairs++;
        end
      end
    end
  endfunction

  // The group offered by fetch; decode takes all of it unless a kill drops it.
  function automatic void do_fetch();
    bit kill = br_kill_i || flush_all_i;
    if (decode_redirect_i) flush_queue(fetched_q, "decode redirect");
    if (offer_valid != '0 && (kill || fetch_valid_i != offer_valid ||
                              fetch_slot_i[0].pc != offer_pc)) begin
      flush_offer(kill ? "kill before decode" : "fetch group withdrawn");
    end
    if (!kill && fetch_valid_i != '0 && offer_valid == '0) begin
      for (int s = 0; s < FetchWidth; s++) begin
        if (fetch_valid_i[s]) begin
          offer[s] = create(fetch_slot_i[s].pc, fetch_slot_i[s].instr, fetch_slot_i[s].is_rvc);
          stage(offer[s], "F");
        end
      end
      offer_valid = fetch_valid_i;
      offer_pc    = fetch_slot_i[0].pc;
    end
    if (!kill && fetch_valid_i[0] && fetch_ready_i) begin
      for (int s = 0; s < FetchWidth; s++) begin
        if (offer_valid[s]) begin
          stage(offer[s], "D");
          fetched_q.push_back(offer[s]);
        end
      end
      offer_valid = '0;
    end
    if (kill) begin
      flush_queue(fetched_q, "kill before decode");
      flush_queue(decoded_q, "kill before rename");
    end
  endfunction

  always @(posedge clk_i) begin
    if (fd != 0 && !rst_i) begin
      do_execute();
      do_commit_and_kill();
      do_issue_and_complete();
      do_decode_out();
      do_rename();
      do_fetch();
      prev_dec_any   = decode_valid_i != '0;
      prev_dec_ready = decode_ready_i;
      prev_kill      = br_kill_i || flush_all_i;
      cycle++;
    end
    commit_head_prev = commit_head_id_i;
  end

  // Instructions still in flight when the run ends are closed as flushed.
  final begin
    if (fd != 0) begin
      int unsigned in_flight;
      foreach (retire_q[i]) close_record(retire_q[i], 0, "");
      retire_q.delete();
      in_flight = recs.num();
      foreach (rob_map[i]) begin
        if (rob_map[i] != NoRecord) close_record(rob_map[i], 1, "end of run");
      end
      flush_queue(decoded_q, "end of run");
      flush_queue(fetched_q, "end of run");
      flush_offer("end of run");
      $fclose(fd);
      $display("PIPEVIEW file=%s instructions=%0d retired=%0d flushed=%0d in_flight=%0d %s", path,
               next_id - 1, n_retired, n_flushed, in_flight, $sformatf("pairs=%0d anomalies=%0d",
                                                                       n_pairs, n_anomalies));
    end
  end

endmodule
