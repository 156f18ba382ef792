// Functional coverage of a top-level run, sampled by the scoreboard on checked records:
// instruction classes by privilege, retirement group sizes, traps by cause, privilege and
// delegation, and pair candidates (a single-cycle producer followed in program order by a
// consumer of its result that is an ALU op, a conditional branch or a store). Pairs formed
// and refused are counted by the core's counters and reported by make perf. Read the results
// with verilator_coverage (get_coverage() returns 0 under Verilator).
class wh_coverage;

  typedef enum int {
    ClsAlu,
    ClsMul,
    ClsDiv,
    ClsLoad,
    ClsStore,
    ClsAmo,
    ClsBranch,
    ClsJump,
    ClsCsr,
    ClsSystem,
    ClsOther
  } instr_class_e;

  typedef enum int {
    TailAlu,
    TailBranch,
    TailStore,
    TailNone
  } tail_kind_e;

  instr_class_e cls;
  bit [1:0] priv;
  bit [4:0] cause;
  bit interrupt;
  bit delegated;
  tail_kind_e tail;
  protected bit prev_alu;
  protected bit [4:0] prev_rd;

  covergroup cg_retire;
    cp_class: coverpoint cls;
    cp_priv: coverpoint priv {bins m = {3}; bins s = {1}; bins u = {0};}
    x_class_priv: cross cp_class, cp_priv;
  endgroup

  covergroup cg_trap;
    cp_cause: coverpoint cause {
      bins exc[] = {[0 : 15]} iff (!interrupt); bins irq[] = {1, 3, 5, 7, 9, 11} iff (interrupt);
    }
    cp_priv: coverpoint priv {bins m = {3}; bins s = {1}; bins u = {0};}
    cp_deleg: coverpoint delegated;
  endgroup

  covergroup cg_pair;
    cp_tail: coverpoint tail {
      bins alu = {TailAlu}; bins branch = {TailBranch}; bins store = {TailStore};
    }
  endgroup

  function new();
    cg_retire = new();
    cg_trap   = new();
    cg_pair   = new();
  endfunction

  static function instr_class_e classify(bit [31:0] ins, bit rvc);
    if (rvc) return ClsOther;
    unique case (ins[6:0])
      7'b0110011, 7'b0111011: return (ins[31:25] == 7'b1) ? (ins[14] ? ClsDiv : ClsMul) : ClsAlu;
      7'b0010011, 7'b0011011, 7'b0110111, 7'b0010111: return ClsAlu;
      7'b0000011: return ClsLoad;
      7'b0100011: return ClsStore;
      7'b0101111: return ClsAmo;
      7'b1100011: return ClsBranch;
      7'b1101111, 7'b1100111: return ClsJump;
      7'b1110011: return (ins[14:12] != 0) ? ClsCsr : ClsSystem;
      default: return ClsOther;
    endcase
  endfunction

  function void sample_retire(wh_retire_t r);
    bit [31:0] ins = r.instr;
    bit uses_prev;
    cls  = classify(ins, r.rvc);
    priv = r.priv;
    cg_retire.sample();
    uses_prev = prev_alu && prev_rd != 0 && (ins[19:15] == prev_rd ||
                                             (ins[24:20] == prev_rd && ins[5]));
    tail = TailNone;
    if (!r.rvc && uses_prev) begin
      if (cls == ClsAlu) tail = TailAlu;
      else if (cls == ClsBranch) tail = TailBranch;
      else if (cls == ClsStore) tail = TailStore;
    end
    if (tail != TailNone) cg_pair.sample();
    prev_alu = !r.rvc && cls == ClsAlu && r.rd_valid;
    prev_rd  = r.rd;
  endfunction

  function void sample_trap(wh_retire_t r, bit to_s_mode);
    cause = r.cause;
    interrupt = r.interrupt;
    priv = r.priv;
    delegated = to_s_mode;
    cg_trap.sample();
    prev_alu = 1'b0;
  endfunction

endclass
