// Scheduler definitions: issue-port numbers, port and broadcast classes of an issue-queue
// entry, the steering rules of ALU-class and load entries, and the oldest-first selection
// functions over the age matrix.
package wh_sched_pkg;

  import wh_cfg_pkg::*;
  import wh_pkg::*;

  // Issue ports (fixed by the architecture).
  localparam int unsigned PortAlu0 = 0;
  localparam int unsigned PortAlu1 = 1;
  localparam int unsigned PortBru = 2;
  localparam int unsigned PortMdu = 3;
  localparam int unsigned PortMem0 = 4;
  localparam int unsigned PortMem1 = 5;
  localparam int unsigned AluLanes = 2;
  // Ports with a waiting station that execute pairs: ALU0, ALU1 and BRU.
  localparam int unsigned PairPorts = 3;

  // Wakeup buses: the scheduler's own (one per ALU0, ALU1, BRU, MDU), then execute, then LSU.
  localparam int unsigned SchedWakeups = 4;
  localparam int unsigned ExecWakeups = 1;
  localparam int unsigned LsuWakeups = 2;
  localparam int unsigned WakeupBuses = NumWakeupBuses;

  // Multiplier broadcast latency from select.
  localparam int unsigned MulLatency = 3;

  typedef logic [IqEntries-1:0] iq_vec_t;
  // iq_mat_t m: m[i][j] set when entry j is older than entry i.
  typedef logic [IqEntries-1:0][IqEntries-1:0] iq_mat_t;

  // Issue-port group an entry may be selected on.
  typedef enum logic [2:0] {
    PC_ALU = 3'd0,  // ALU0, ALU1 or BRU (single-cycle ops and every pair)
    PC_BRU = 3'd1,  // BRU (branches)
    PC_MDU = 3'd2,  // MDU (multiply, divide, CSR)
    PC_LD  = 3'd3,  // MEM0 or MEM1
    PC_ST  = 3'd4   // MEM0 only (stores, AMOs, LR/SC)
  } port_class_e;

  // When the scheduler broadcasts an entry's destination tag.
  typedef enum logic [1:0] {
    BC_NONE = 2'd0,  // no destination, or the executing unit broadcasts it
    BC_L1   = 2'd1,  // select + 1
    BC_L3   = 2'd2   // select + MulLatency
  } bcast_e;

  function automatic port_class_e port_class_of(logic is_pair, fu_e head_fu);
    port_class_e pc;
    if (is_pair) begin
      pc = PC_ALU;
    end else begin
      unique case (head_fu)
        FU_ALU:  pc = PC_ALU;
        FU_BRU:  pc = PC_BRU;
        FU_LD:   pc = PC_LD;
        FU_ST:   pc = PC_ST;
        default: pc = PC_MDU;  // FU_MUL, FU_DIV, FU_CSR (FU_SYS never enters)
      endcase
    end
    return pc;
  endfunction

  function automatic bcast_e bcast_of(logic dst_valid, logic is_pair, fu_e head_fu);
    bcast_e bc;
    if (!dst_valid) begin
      bc = BC_NONE;
    end else if (is_pair) begin
      bc = BC_L1;
    end else begin
      unique case (head_fu)
        FU_ALU, FU_BRU: bc = BC_L1;
        FU_MUL:         bc = BC_L3;
        default:        bc = BC_NONE;
      endcase
    end
    return bc;
  endfunction

  // Port an ALU-class or load entry requests (its steering): ALU0 or MEM0, ALU1 or MEM1, BRU.
  // A pair with a store tail is steered only to ALU0 (one store-tail pair a cycle, and only
  // ALU0 and ALU1 reach agu slot 0), a load only to MEM0 or MEM1.
  typedef enum logic [1:0] {
    SP_P0  = 2'd0,  // ALU0 (ALU class) or MEM0 (load)
    SP_P1  = 2'd1,  // ALU1 or MEM1
    SP_BRU = 2'd2   // BRU (single ALU operations and pairs without a store tail)
  } steer_e;

  // Steering at dispatch from slot w (and at a tail's attach, with is_pair set): single ALU
  // operations by w mod 3 (ALU0, ALU1, BRU), pairs and loads by w mod 2, store-tail pairs ALU0.
  // Pairs start on the lanes and reach BRU by the wakeup and loss rules.
  function automatic steer_e steer_at_write(int unsigned w, logic is_pair, logic st_pair,
                                            port_class_e pc);
    steer_e st;
    if (pc == PC_ALU && !is_pair) begin
      st = steer_e'(w % 3);
    end else if ((pc == PC_ALU && !st_pair) || pc == PC_LD) begin
      st = steer_e'(w % 2);
    end else begin
      st = SP_P0;
    end
    return st;
  endfunction

  // Steering of an ALU-class entry whose source is readied by the broadcast of issue port b
  // (ALU0, ALU1 or BRU; bus_pair: the producer there is a pair). A single operation takes the
  // producer's port, or BRU when the producer on a lane is a pair (the lanes are then left to
  // pairs). A pair takes the producer's port when the producer is a pair, and ALU0 for a
  // single producer on BRU (BRU is left to single operations); when a pair was granted on
  // that port in this cycle (pair_grant: it is occupied in the next one), the pair takes the
  // other lane instead (ALU0 for BRU). A store-tail pair takes ALU0.
  function automatic steer_e steer_at_wakeup(int unsigned b, logic is_pair, logic st_pair,
                                             logic bus_pair, logic [PairPorts-1:0] pair_grant);
    steer_e st;
    int unsigned port;
    port = (b == PortBru && !bus_pair) ? PortAlu0 : b;
    if (st_pair) begin
      st = SP_P0;
    end else if (!is_pair) begin
      st = (b != PortBru && bus_pair) ? SP_BRU : steer_e'(b);
    end else if (pair_grant[port]) begin
      st = (port == PortAlu0) ? SP_P1 : SP_P0;
    end else begin
      st = steer_e'(port);
    end
    return st;
  endfunction

  // Steering after a cycle in which the entry requested and was not granted: the next port
  // of its class (ALU0, ALU1, BRU for single ALU operations and pairs; MEM0, MEM1 for loads;
  // a store-tail pair stays on ALU0).
  function automatic steer_e steer_after_loss(steer_e cur, logic st_pair, port_class_e pc);
    steer_e st;
    if (pc == PC_ALU && st_pair) begin
      st = SP_P0;
    end else if (pc == PC_ALU) begin
      st = (cur == SP_P0) ? SP_P1 : (cur == SP_P1) ? SP_BRU : SP_P0;
    end else begin
      st = (cur == SP_P0) ? SP_P1 : SP_P0;
    end
    return st;
  endfunction

  // One-hot: the requesting entry with no older requesting entry.
  function automatic iq_vec_t oldest(iq_vec_t req, iq_mat_t older);
    iq_vec_t sel;
    for (int unsigned i = 0; i < IqEntries; i++) begin
      sel[i] = req[i] & ~|(req & older[i]);
    end
    return sel;
  endfunction

  // One-hot: the oldest request once the oldest is removed (a second pass of the same trees;
  // used by allocation only, which reads registered state).
  function automatic iq_vec_t second_oldest(iq_vec_t req, iq_mat_t older);
    return oldest(req & ~oldest(req, older), older);
  endfunction

endpackage
