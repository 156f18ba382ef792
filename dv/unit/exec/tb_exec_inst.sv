// One instruction of the exec bench's program: a single operation or a macro-op pair, with
// the values and outcomes the bench's model computes when the bench's scheduler issues it.
package tb_exec_inst_pkg;
  import wh_pkg::*;

  typedef enum int {
    IkAlu,    // single ALU operation on ALU0 or ALU1
    IkPair,   // head and tail on ALU0 or ALU1
    IkBru,    // branch or jump on BRU
    IkMul,    // multiply on MDU
    IkDiv,    // divide on MDU
    IkLoad,   // load on MEM0 or MEM1
    IkStore,  // store on MEM0
    IkCsr     // CSR access on MDU, alone in the machine
  } inst_kind_e;

  class tb_exec_inst;
    inst_kind_e       kind;
    exec_uop_t        head;  // the single operation, or the pair's head
    exec_uop_t        tail;  // the pair's tail
    int               port;  // issue port, chosen at issue
    longint           gen_cycle;  // cycle the bench generated it (dispatch)
    longint           rr;  // register-read cycle, -1 until issued
    longint           wake;  // divide: observed tag broadcast cycle, -1 until seen
    bit               issued;
    bit               killed;
    bit         [1:0] st_parts;  // store on MEM0: the parts the scheduler names ({data, address})
    // Branch masks: head.br_mask and tail.br_mask are kept current with every resolve
    // broadcast; the values before the last broadcast and at rename are kept as well.
    int               ckpt_id;  // checkpoint this instruction's branch owns, -1 when none
    br_mask_t         head_mask_prev;
    br_mask_t         tail_mask_prev;
    br_mask_t         orig_mask;  // the pair's tail's (or the single op's) mask at rename
    // Model values
    xlen_t            head_rs1;
    xlen_t            head_rs2;
    xlen_t            head_value;
    xlen_t            tail_rs1;
    xlen_t            tail_rs2;
    xlen_t            tail_value;
    // Branch outcome of the BRU operation or of a branch tail
    bit               mispredict;
    bit               taken;
    xlen_t            target;
    xlen_t            next_pc;
    br_kind_e         rep_kind;
    // CSR request as the CSR file must see it
    xlen_t            csr_wdata;
    bit               csr_write;
    bit               csr_illegal;

    function new();
      rr      = -1;
      wake    = -1;
      ckpt_id = -1;
    endfunction

    // Clears the resolved bits of this cycle's broadcast, keeping the previous masks.
    function void resolve(br_mask_t resolve_mask);
      head_mask_prev = head.br_mask;
      tail_mask_prev = tail.br_mask;
      head.br_mask   = head.br_mask & ~resolve_mask;
      tail.br_mask   = tail.br_mask & ~resolve_mask;
    endfunction

    // Youngest ROB entry of the instruction.
    function rob_id_t last_id();
      return (kind == IkPair) ? tail.rob_id : head.rob_id;
    endfunction

    function bit tail_is_branch();
      return (kind == IkPair) && (tail.fu == FU_BRU);
    endfunction

    function bit tail_is_store();
      return (kind == IkPair) && (tail.fu == FU_ST);
    endfunction

    // Cycle of the branch resolution (EX of the BRU operation or of the tail).
    function longint resolve_cycle();
      return (kind == IkPair) ? rr + 2 : rr + 1;
    endfunction
  endclass

endpackage
