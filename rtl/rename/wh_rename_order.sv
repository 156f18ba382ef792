// Ordering classes of the uops at rename, and the hold of loads behind a FENCE.
// Classes, from the uop's op, CSR address, rs1 field and fence bits (decode's serialize bit is
// used for the system instructions only):
//   drain_before: taken only into an empty ROB (a CSR write with side effects on fetch,
//     translation, interrupts or the counters' configuration: csr_serial_o; FENCE.I,
//     SFENCE.VMA, xRET, WFI). Other CSR accesses enter a non-empty ROB: the scheduler issues
//     them only at the ROB head, so they still read every older effect;
//   drain_after: nothing after it is taken until the ROB is empty again, and the ROB restarts
//     fetch after it (the drain_before class);
//   load_hold: a load, LR, SC or AMO after a FENCE whose successor set names reads (R or I)
//     and whose predecessor set is not empty: held until that FENCE has retired and, when the
//     predecessor set names writes (W or O), the store queue has drained every store.
// Latency: classification combinational; the hold is set by a FENCE taken in cycle C (loads
// after it in the same run are held by fence_run_o) and read from C+1. A branch kill of the
// youngest such FENCE moves the wait to the killing branch; flush_all clears it.
module wh_rename_order
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_i,
    // Slots of the present group
    input  logic    [DecodeWidth-1:0] valid_i,
    input  uop_t    [DecodeWidth-1:0] uop_i,
    input  rob_id_t [DecodeWidth-1:0] rob_id_i,        // identifier each slot would receive
    input  logic    [DecodeWidth-1:0] take_i,          // slots taken this cycle
    // Classes
    output logic    [DecodeWidth-1:0] drain_before_o,
    output logic    [DecodeWidth-1:0] drain_after_o,
    output logic    [DecodeWidth-1:0] csr_serial_o,
    output logic    [DecodeWidth-1:0] load_hold_o,
    // Machine state
    input  logic                      head_valid_i,    // the ROB holds an instruction
    input  rob_id_t                   head_id_i,       // oldest instruction in flight
    input  logic    [   SqIdxWidth:0] sq_free_i,
    input  logic                      br_kill_i,
    input  rob_id_t                   br_rob_id_i,
    input  logic                      flush_i
);

  // FENCE fields: fm[31:28], predecessor PI PO PR PW [27:24], successor SI SO SR SW [23:20].
  localparam int unsigned PredLsb = 24;
  localparam int unsigned SuccLsb = 20;
  localparam int unsigned SetR = 1;  // bit of R within a set (I O R W from bit 3 down)
  localparam int unsigned SetI = 3;
  localparam int unsigned SetW = 0;
  localparam int unsigned SetO = 2;

  // CSR writes without side effects on other units or on the instructions after them: trap
  // state read by a later trap or xRET at commit, scratch registers and counter values.
  function automatic logic csr_plain_write(csr_addr_t a);
    logic plain;
    plain = (a == CSR_SSCRATCH) || (a == CSR_SEPC) || (a == CSR_SCAUSE) || (a == CSR_STVAL) ||
            (a == CSR_STVEC) || (a == CSR_MSCRATCH) || (a == CSR_MEPC) || (a == CSR_MCAUSE) ||
            (a == CSR_MTVAL) || (a == CSR_MTVEC) || (a == CSR_MEDELEG) || (a == CSR_DPC) ||
            (a == CSR_DSCRATCH0) || (a == CSR_MCYCLE) || (a == CSR_MINSTRET);
    // mhpmcounter3..31
    plain = plain || ((a[11:5] == CSR_MCYCLE[11:5]) && (a[4:0] >= 5'd3));
    return plain;
  endfunction

  logic [DecodeWidth-1:0] is_csr;
  logic [DecodeWidth-1:0] csr_writes;
  logic [DecodeWidth-1:0] sys_serial;
  logic [DecodeWidth-1:0] fence_orders;  // a FENCE that holds the loads after it
  logic [DecodeWidth-1:0] fence_drain;  // ... and the drain of the store queue
  logic [DecodeWidth-1:0] ordered_load;

  for (genvar j = 0; j < DecodeWidth; j++) begin : gen_class
    logic [3:0] pred;
    logic [3:0] succ;
    logic       is_fence;
    logic       mem_read;
    assign pred = uop_i[j].instr[PredLsb+:4];
    assign succ = uop_i[j].instr[SuccLsb+:4];
    assign is_fence = !uop_i[j].exc_valid && (uop_i[j].fu == FU_SYS) && (uop_i[j].op == OP_FENCE);
    assign fence_orders[j] = is_fence && (succ[SetR] || succ[SetI]) && (pred != '0);
    assign fence_drain[j] = fence_orders[j] && (pred[SetW] || pred[SetO]);
    assign is_csr[j] = !uop_i[j].exc_valid && (uop_i[j].fu == FU_CSR);
    // CSRRW always writes; CSRRS and CSRRC write when rs1 (or the uimm in its field) is not 0.
    assign csr_writes[j] = (uop_i[j].op == OP_CSRRW) || (uop_i[j].rs1 != '0);
    assign csr_serial_o[j] = is_csr[j] && csr_writes[j] && !csr_plain_write(uop_i[j].imm[11:0]);
    assign sys_serial[j] = !is_csr[j] && uop_i[j].serialize;
    assign mem_read        = (uop_i[j].fu == FU_LD) ||
                             ((uop_i[j].fu == FU_ST) && (uop_i[j].op != OP_STORE));
    assign ordered_load[j] = !uop_i[j].exc_valid && mem_read;
    assign drain_before_o[j] = valid_i[j] && (csr_serial_o[j] || sys_serial[j]);
    assign drain_after_o[j] = valid_i[j] && (csr_serial_o[j] || sys_serial[j]);
  end

  // ------------------------------------------------------------------------------------
  // Hold of loads behind the youngest ordering FENCE in flight
  // ------------------------------------------------------------------------------------
  logic    hold_q;
  logic    hold_d;
  logic    drain_q;
  logic    drain_d;
  rob_id_t fence_id_q;
  rob_id_t fence_id_d;
  logic    fence_retired;
  logic    sq_empty;

  assign fence_retired = !head_valid_i || rob_younger(head_id_i, fence_id_q);
  assign sq_empty      = sq_free_i == (SqIdxWidth + 1)'(SqEntries);

  // A load is held by a FENCE in flight or by one earlier in the same run.
  always_comb begin
    logic fence_seen;
    fence_seen = 1'b0;
    for (int j = 0; j < DecodeWidth; j++) begin
      load_hold_o[j] = valid_i[j] && ordered_load[j] && (hold_q || fence_seen);
      fence_seen     = fence_seen || (valid_i[j] && fence_orders[j]);
    end
  end

  always_comb begin
    hold_d     = hold_q;
    drain_d    = drain_q;
    fence_id_d = fence_id_q;
    if (hold_q && fence_retired && (!drain_q || sq_empty)) begin
      hold_d  = 1'b0;
      drain_d = 1'b0;
    end
    if (br_kill_i && hold_q && rob_younger(fence_id_q, br_rob_id_i)) begin
      // An older FENCE may still be in flight: wait for everything up to the branch.
      fence_id_d = br_rob_id_i;
    end
    for (int j = 0; j < DecodeWidth; j++) begin
      if (take_i[j] && fence_orders[j]) begin
        hold_d     = 1'b1;
        drain_d    = drain_d || fence_drain[j];
        fence_id_d = rob_id_i[j];
      end
    end
    if (flush_i) begin
      hold_d  = 1'b0;
      drain_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      hold_q  <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      hold_q  <= hold_d;
      drain_q <= drain_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_d) begin
      fence_id_q <= fence_id_d;
    end
  end

endmodule
