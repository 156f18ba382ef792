// Whistler-CPU shared definitions: RV64 encodings, exception causes, CSR addresses, the
// decoded micro-op and the identifiers that travel between units.
//
// Every type here is sized from wh_cfg_pkg, so one compile holds exactly one configuration.
// Ages compare through rob_id_t, which carries a wrap bit above the ROB index.
package wh_pkg;

  import wh_cfg_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Basic widths and identifiers
  // ---------------------------------------------------------------------------------------
  localparam int unsigned XLEN = 64;

  typedef logic [XLEN-1:0] xlen_t;
  typedef logic [PAddrWidth-1:0] paddr_t;
  typedef logic [4:0] areg_t;  // architectural register number
  typedef logic [PregWidth-1:0] preg_t;  // physical register number
  typedef logic [CkptWidth-1:0] ckpt_t;  // rename checkpoint number
  typedef logic [FtqIdxWidth-1:0] ftq_idx_t;  // fetch target queue entry
  typedef logic [LqIdxWidth-1:0] lq_idx_t;
  typedef logic [SqIdxWidth-1:0] sq_idx_t;

  // ROB identifier: {wrap, index}. The wrap bit toggles each time the index wraps, so two
  // live identifiers are ordered by comparing indices and flipping the result when the wrap
  // bits differ.
  typedef struct packed {
    logic                   wrap;
    logic [RobIdxWidth-1:0] idx;
  } rob_id_t;

  // True when a is strictly younger (later in program order) than b.
  function automatic logic rob_younger(rob_id_t a, rob_id_t b);
    return (a.wrap != b.wrap) ^ (a.idx > b.idx);
  endfunction

  // Branch mask: one bit per branch checkpoint. The mask of an operation in flight has the
  // bit of every checkpointed branch older than it that has not resolved yet; rename assigns
  // it, and every unit that holds the operation (a queue entry or a pipeline register) keeps
  // it current with the two registered broadcasts of wh_flush_if:
  //   kill_mask:    the operation is removed when its mask shares a bit with it;
  //   resolve_mask: those bits are cleared from its mask (branches resolved as predicted).
  // Both apply in the cycle they are broadcast, to every entry held and to every entry
  // written in that cycle. A checkpoint number is reused only after the broadcast that
  // cleared or killed it (doc/architecture.rst, "Branch masks").
  typedef logic [BranchCkpts-1:0] br_mask_t;

  function automatic logic br_mask_killed(br_mask_t mask, br_mask_t kill_mask);
    return |(mask & kill_mask);
  endfunction

  function automatic br_mask_t br_mask_resolve(br_mask_t mask, br_mask_t resolve_mask);
    return mask & ~resolve_mask;
  endfunction

  function automatic br_mask_t br_mask_bit(ckpt_t ckpt);
    return br_mask_t'(1) << ckpt;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Privilege levels
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PRIV_U = 2'b00,
    PRIV_S = 2'b01,
    PRIV_M = 2'b11
  } priv_e;

  // ---------------------------------------------------------------------------------------
  // RV64 major opcodes (inst[6:0])
  // ---------------------------------------------------------------------------------------
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP32 = 7'b0111011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // ---------------------------------------------------------------------------------------
  // Exception and interrupt causes (mcause without the interrupt bit)
  // ---------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    EXC_INSTR_MISALIGNED = 5'd0,
    EXC_INSTR_ACCESS     = 5'd1,
    EXC_ILLEGAL_INSTR    = 5'd2,
    EXC_BREAKPOINT       = 5'd3,
    EXC_LOAD_MISALIGNED  = 5'd4,
    EXC_LOAD_ACCESS      = 5'd5,
    EXC_STORE_MISALIGNED = 5'd6,
    EXC_STORE_ACCESS     = 5'd7,
    EXC_ECALL_U          = 5'd8,
    EXC_ECALL_S          = 5'd9,
    EXC_ECALL_M          = 5'd11,
    EXC_INSTR_PAGE_FAULT = 5'd12,
    EXC_LOAD_PAGE_FAULT  = 5'd13,
    EXC_STORE_PAGE_FAULT = 5'd15,
    // A load or store trigger with action 1 (enter debug mode) reported by the load-store
    // unit through its completion; the ROB enters debug mode and writes no cause CSR.
    EXC_TRIGGER_DEBUG    = 5'd24
  } exc_cause_e;

  localparam logic [4:0] IRQ_S_SOFT = 5'd1;
  localparam logic [4:0] IRQ_M_SOFT = 5'd3;
  localparam logic [4:0] IRQ_S_TIMER = 5'd5;
  localparam logic [4:0] IRQ_M_TIMER = 5'd7;
  localparam logic [4:0] IRQ_S_EXT = 5'd9;
  localparam logic [4:0] IRQ_M_EXT = 5'd11;

  // ---------------------------------------------------------------------------------------
  // CSR addresses
  // ---------------------------------------------------------------------------------------
  typedef logic [11:0] csr_addr_t;

  localparam csr_addr_t CSR_SSTATUS = 12'h100;
  localparam csr_addr_t CSR_SIE = 12'h104;
  localparam csr_addr_t CSR_STVEC = 12'h105;
  localparam csr_addr_t CSR_SCOUNTEREN = 12'h106;
  localparam csr_addr_t CSR_SSCRATCH = 12'h140;
  localparam csr_addr_t CSR_SEPC = 12'h141;
  localparam csr_addr_t CSR_SCAUSE = 12'h142;
  localparam csr_addr_t CSR_STVAL = 12'h143;
  localparam csr_addr_t CSR_SIP = 12'h144;
  localparam csr_addr_t CSR_SATP = 12'h180;
  localparam csr_addr_t CSR_MSTATUS = 12'h300;
  localparam csr_addr_t CSR_MISA = 12'h301;
  localparam csr_addr_t CSR_MEDELEG = 12'h302;
  localparam csr_addr_t CSR_MIDELEG = 12'h303;
  localparam csr_addr_t CSR_MIE = 12'h304;
  localparam csr_addr_t CSR_MTVEC = 12'h305;
  localparam csr_addr_t CSR_MCOUNTEREN = 12'h306;
  localparam csr_addr_t CSR_MCOUNTINHIBIT = 12'h320;
  localparam csr_addr_t CSR_MHPMEVENT3 = 12'h323;  // ..0x32A for the 8 counters
  localparam csr_addr_t CSR_MSCRATCH = 12'h340;
  localparam csr_addr_t CSR_MEPC = 12'h341;
  localparam csr_addr_t CSR_MCAUSE = 12'h342;
  localparam csr_addr_t CSR_MTVAL = 12'h343;
  localparam csr_addr_t CSR_MIP = 12'h344;
  localparam csr_addr_t CSR_TSELECT = 12'h7A0;
  localparam csr_addr_t CSR_DCSR = 12'h7B0;
  localparam csr_addr_t CSR_DPC = 12'h7B1;
  localparam csr_addr_t CSR_DSCRATCH0 = 12'h7B2;
  // Custom machine-mode read/write CSR: core control (bit 0 disables macro-op grouping).
  localparam csr_addr_t CSR_MWHCTL = 12'h7C0;
  localparam csr_addr_t CSR_MCYCLE = 12'hB00;
  localparam csr_addr_t CSR_MINSTRET = 12'hB02;
  localparam csr_addr_t CSR_MHPMCOUNTER3 = 12'hB03;  // ..0xB0A
  localparam csr_addr_t CSR_CYCLE = 12'hC00;
  localparam csr_addr_t CSR_TIME = 12'hC01;
  localparam csr_addr_t CSR_INSTRET = 12'hC02;
  localparam csr_addr_t CSR_HPMCOUNTER3 = 12'hC03;  // ..0xC0A
  localparam csr_addr_t CSR_MVENDORID = 12'hF11;
  localparam csr_addr_t CSR_MARCHID = 12'hF12;
  localparam csr_addr_t CSR_MIMPID = 12'hF13;
  localparam csr_addr_t CSR_MHARTID = 12'hF14;

  localparam int unsigned MwhctlGroupingOff = 0;  // bit of CSR_MWHCTL

  // ---------------------------------------------------------------------------------------
  // Micro-op classification
  // ---------------------------------------------------------------------------------------
  // Functional unit class. Selects the issue port group in the scheduler.
  typedef enum logic [2:0] {
    FU_ALU = 3'd0,  // single-cycle integer ops, LUI, AUIPC (ports ALU0, ALU1)
    FU_BRU = 3'd1,  // conditional branches, JAL, JALR (port BRU, or an ALU lane as a pair tail)
    FU_MUL = 3'd2,  // pipelined multiplier (port MDU)
    FU_DIV = 3'd3,  // iterative divider (port MDU)
    FU_LD  = 3'd4,  // loads (ports MEM0, MEM1)
    FU_ST  = 3'd5,  // stores, AMOs, LR, SC (port MEM0)
    FU_CSR = 3'd6,  // CSR access, executed alone (port MDU, serialized)
    FU_SYS = 3'd7   // ECALL, EBREAK, xRET, WFI, FENCE, FENCE.I, SFENCE.VMA: completed by the ROB
  } fu_e;

  // Operation. One flat encoding across units; the unit named by fu_e interprets it.
  typedef enum logic [5:0] {
    // FU_ALU
    OP_ADD,
    OP_SUB,
    OP_SLL,
    OP_SLT,
    OP_SLTU,
    OP_XOR,
    OP_SRL,
    OP_SRA,
    OP_OR,
    OP_AND,
    OP_LUI,
    OP_AUIPC,
    // FU_BRU
    OP_BEQ,
    OP_BNE,
    OP_BLT,
    OP_BGE,
    OP_BLTU,
    OP_BGEU,
    OP_JAL,
    OP_JALR,
    // FU_MUL
    OP_MUL,
    OP_MULH,
    OP_MULHSU,
    OP_MULHU,
    // FU_DIV
    OP_DIV,
    OP_DIVU,
    OP_REM,
    OP_REMU,
    // FU_LD (size and sign in mem_size / mem_signed)
    OP_LOAD,
    OP_LR,
    // FU_ST
    OP_STORE,
    OP_SC,
    OP_AMOSWAP,
    OP_AMOADD,
    OP_AMOXOR,
    OP_AMOAND,
    OP_AMOOR,
    OP_AMOMIN,
    OP_AMOMAX,
    OP_AMOMINU,
    OP_AMOMAXU,
    // FU_CSR (the source is rs1 or, with src2_imm... see decode: csr_uimm)
    OP_CSRRW,
    OP_CSRRS,
    OP_CSRRC,
    // FU_SYS
    OP_ECALL,
    OP_EBREAK,
    OP_MRET,
    OP_SRET,
    OP_DRET,
    OP_WFI,
    OP_FENCE,
    OP_FENCE_I,
    OP_SFENCE_VMA,
    // FU_ST: cache-block operations on the 64-byte block that holds rs1 (Zicbom, Zicboz)
    OP_CBO_CLEAN,
    OP_CBO_FLUSH,
    OP_CBO_INVAL,
    OP_CBO_ZERO,
    // FU_LD: prefetch.r / prefetch.w (Zicbop), a hint to fetch the block of rs1 + offset
    OP_PREFETCH
  } op_e;

  typedef enum logic [1:0] {
    MEM_B = 2'd0,
    MEM_H = 2'd1,
    MEM_W = 2'd2,
    MEM_D = 2'd3
  } mem_size_e;

  // Branch kind recorded in the BTB and used to steer the return stack.
  typedef enum logic [2:0] {
    BR_NONE  = 3'd0,
    BR_COND  = 3'd1,
    BR_JUMP  = 3'd2,  // JAL without link to ra/t0
    BR_CALL  = 3'd3,  // JAL or JALR writing ra or t0
    BR_RET   = 3'd4,  // JALR reading ra or t0, not writing them
    BR_INDIR = 3'd5,  // other JALR
    BR_CORET = 3'd6   // JALR writing one link register and reading the other: pop, then push
  } br_kind_e;

  // ---------------------------------------------------------------------------------------
  // Macro-op pointer ("Macro-op Scheduling and Execution", section 6.3.5): stored per head
  // instruction. `offset` is the instruction count from head to tail (1..MopScope-1, 0 means
  // no pair); `ctrl` is set when exactly one taken direct branch lies between head and tail,
  // so the pointer is used only while the predictor follows the same path.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned MopOffsetWidth = $clog2(MopScope);

  typedef struct packed {
    logic                      ctrl;
    logic [MopOffsetWidth-1:0] offset;
  } mop_ptr_t;

  // Slots of a fetch block: one per 16-bit parcel, so a pointer is found by the parcel
  // position of its head.
  localparam int unsigned FetchParcels = FetchBlockBytes / 2;

  // Why a candidate pair was not formed. Counted by the performance monitor.
  typedef enum logic [2:0] {
    MOP_REFUSE_NONE     = 3'd0,
    MOP_REFUSE_CYCLE    = 3'd1,  // grouping would create a dependence cycle
    MOP_REFUSE_LAST_ARR = 3'd2,  // the tail would wait on a last-arriving operand
    MOP_REFUSE_SOURCES  = 3'd3,  // more external sources than an issue-queue entry holds
    MOP_REFUSE_SPLIT    = 3'd4,  // the tail is not in the same rename group
    MOP_REFUSE_PATH     = 3'd5,  // predicted path differs from the pointer's control bit
    MOP_REFUSE_DISABLED = 3'd6   // grouping disabled through CSR_MWHCTL
  } mop_refuse_e;

  // ---------------------------------------------------------------------------------------
  // Decoded micro-op: produced by decode, consumed by rename and carried (with physical
  // registers added) into the issue queue and the ROB.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    xlen_t pc;
    logic [31:0] instr;  // original encoding; a compressed one sits in [15:0]
    logic is_rvc;  // 2-byte instruction
    fu_e fu;
    op_e op;
    logic is_word;  // RV64 *W operation (32-bit result, sign-extended)
    mem_size_e mem_size;
    logic mem_signed;  // loads: sign-extend
    logic aq;  // AMO/LR/SC ordering bits
    logic rl;
    areg_t rs1;
    areg_t rs2;
    areg_t rd;
    logic rs1_valid;  // reads rs1 (x0 reads are marked invalid)
    logic rs2_valid;
    logic rd_valid;  // writes rd, and rd != x0
    logic src1_pc;  // operand A is the PC (AUIPC, JAL)
    logic src2_imm;  // operand B is the immediate
    logic [31:0] imm;  // sign-extended to XLEN by the consumer; CSR: {csr_addr, uimm}
    logic serialize;  // CSR, FENCE.I, SFENCE.VMA, xRET, WFI: dispatched alone
    // Exception detected in fetch or decode (carried to commit).
    logic exc_valid;
    exc_cause_e exc_cause;
    logic exc_upper;  // fetch fault on the second half of a 32-bit instruction (tval pc + 2)
    // Branch prediction made by fetch for this instruction.
    br_kind_e br_kind;
    logic pred_taken;
    xlen_t pred_target;
    ftq_idx_t ftq_idx;
    // Macro-op pairing, resolved by decode's formation check for this group.
    logic mop_head;  // this uop is the head of a pair; the tail follows it
    logic [MopOffsetWidth-1:0] mop_offset;  // instructions from head to tail (the tail may be
                                            // in the next decode group)
    logic mop_tail;  // this uop is the tail of a pair
  } uop_t;

  // Functions shared by decode and the execution units.
  function automatic xlen_t sext32(logic [31:0] v);
    return {{32{v[31]}}, v};
  endfunction

  function automatic logic fu_is_mem(fu_e fu);
    return (fu == FU_LD) || (fu == FU_ST);
  endfunction

  // A cache-block operation: it acts on the whole 64-byte block of its address.
  function automatic logic op_is_cbo(op_e op);
    return (op == OP_CBO_CLEAN) || (op == OP_CBO_FLUSH) || (op == OP_CBO_INVAL) ||
           (op == OP_CBO_ZERO);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Renamed micro-op: what the payload RAM holds and the execution units receive. A pair's
  // head and tail are each one exec_uop_t; the tail marks which of its operands is the head's
  // result (forwarded inside the ALU lane by its waiting station).
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    xlen_t       pc;
    logic        is_rvc;
    fu_e         fu;
    op_e         op;
    logic        is_word;
    mem_size_e   mem_size;
    logic        mem_signed;
    logic        aq;
    logic        rl;
    logic        src1_pc;
    logic        src2_imm;
    logic [31:0] imm;
    logic        rs1_valid;
    logic        rs2_valid;
    preg_t       rs1_preg;       // register read at the register-read stage
    preg_t       rs2_preg;
    logic        rs1_from_head;  // tail only: operand A is the head's result
    logic        rs2_from_head;  // tail only: operand B is the head's result
    logic        rd_valid;
    preg_t       rd_preg;
    rob_id_t     rob_id;
    lq_idx_t     lq_idx;         // loads: allocated load queue entry
    sq_idx_t     sq_idx;         // stores: allocated entry; loads: youngest older store + 1
    logic        has_ckpt;       // branches: owns checkpoint ckpt (its bit in later masks)
    ckpt_t       ckpt;           // branches: checkpoint to restore on a mispredict
    br_mask_t    br_mask;        // unresolved checkpointed branches older than this op
    br_kind_e    br_kind;
    logic        pred_taken;
    xlen_t       pred_target;
    ftq_idx_t    ftq_idx;
  } exec_uop_t;

  // Tag broadcast on a wakeup bus: the consumer may be selected in the next cycle, and the
  // value is readable by its register-read stage two cycles after the broadcast (from the
  // register file or a write-back bypass), or by its execute stage three cycles after.
  typedef struct packed {
    logic  valid;
    preg_t tag;
  } wakeup_t;

  // Wakeup buses every consumer compares: the scheduler's four (ALU0, ALU1, BRU, multiplier),
  // the divider and CSR port's one and the two load pipes' (wh_wakeup_if N=4, 1 and 2).
  localparam int unsigned NumWakeupBuses = 7;

  // Wakeup compare: the tag is on one of the buses this cycle (a PregWidth equality per bus
  // and an OR over the buses, two to three levels after the bus registers).
  function automatic logic wakeup_hit(preg_t tag, wakeup_t [NumWakeupBuses-1:0] buses);
    logic hit;
    hit = 1'b0;
    for (int unsigned b = 0; b < NumWakeupBuses; b++) begin
      hit = hit | (buses[b].valid & (buses[b].tag == tag));
    end
    return hit;
  endfunction

  // Completion report to the ROB, one per write-back port and cycle.
  typedef struct packed {
    logic       valid;
    rob_id_t    rob_id;
    logic       exc_valid;
    exc_cause_e exc_cause;
    xlen_t      exc_tval;
    logic       refetch;      // re-execute from this instruction at commit (ordering violation)
    logic       flush_after;  // retire it, then flush and refetch every younger instruction
  } complete_t;

  // ---------------------------------------------------------------------------------------
  // Fetch slot: one instruction delivered by fetch to decode.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    xlen_t       pc;
    logic [31:0] instr;        // raw bits; a compressed instruction sits in [15:0]
    logic        is_rvc;
    logic        exc_valid;    // fetch fault on this instruction (access, page, misaligned)
    exc_cause_e  exc_cause;
    logic        exc_upper;    // the fault is on the second half (tval is pc + 2)
    br_kind_e    pred_kind;    // kind recorded by the BTB hit, BR_NONE without a hit
    logic        pred_taken;   // fetch redirected after this instruction
    xlen_t       pred_target;
    ftq_idx_t    ftq_idx;      // fetch target queue entry of the instruction's fetch block
    mop_ptr_t    mop_ptr;      // MOP pointer of the parcel the instruction starts at (fetch's
                               // lookup of the MOP table; offset 0 when there is none)
  } fetch_slot_t;

  // ---------------------------------------------------------------------------------------
  // Issue-queue dispatch entry: one per issue-queue entry, a pair included. Sources are the
  // wake tags the entry waits on (a consumer of a pair's head waits on the pair's tag).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned IqSources = 3;  // a pair may have three external sources

  typedef struct packed {
    logic                  is_pair;
    // Head of a pair whose tail is in the next rename group: the entry is not selectable in
    // the cycle after its dispatch, when rename either attaches the tail (wh_dispatch_if's
    // attach fields) or leaves it a single op. dst_tag is then the head's own register.
    logic                  tail_pending;
    logic [IqSources-1:0]  src_valid;
    preg_t [IqSources-1:0] src_tag;
    logic [IqSources-1:0]  src_ready;     // already ready at dispatch
    logic                  dst_valid;     // the entry broadcasts dst_tag when it issues
    preg_t                 dst_tag;
    exec_uop_t             head;          // a single op is the head with is_pair clear
    exec_uop_t             tail;
  } iq_dispatch_t;

  // ---------------------------------------------------------------------------------------
  // ROB allocation record, written at dispatch for every instruction (each half of a pair).
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    xlen_t       pc;
    logic [31:0] instr;
    logic        is_rvc;
    fu_e         fu;
    op_e         op;
    logic        rd_valid;
    areg_t       rd;
    preg_t       rd_preg;
    preg_t       old_preg;   // previous mapping of rd, freed at commit
    logic        exc_valid;  // exception from fetch or decode; completes at dispatch
    exc_cause_e  exc_cause;
    logic        exc_upper;  // fetch fault on the second half of the instruction (tval pc + 2)
    logic        has_ckpt;   // a checkpoint was taken for this branch
    ckpt_t       ckpt;
    ftq_idx_t    ftq_idx;
    logic        is_load;
    logic        is_store;
    logic        mop_head;
    logic        mop_tail;
    logic        serialize;  // CSR write that restarts fetch after it retires (set by rename)
    logic        br_taken;   // branch predicted taken (the trace's direction unless killed)
  } rob_alloc_t;

  // Imprecise bus errors recorded by the CSR file (custom CSR mbuserr, local interrupt 24).
  typedef enum logic [1:0] {
    BUS_ERR_STORE     = 2'd0,  // failed refill of a line holding committed store bytes
    BUS_ERR_WRITEBACK = 2'd1,  // write response error on a dirty-line write-back
    BUS_ERR_PROTOCOL  = 2'd2,  // response with an ID not in flight or a wrong RLAST
    BUS_ERR_OTHER     = 2'd3
  } bus_err_kind_e;
  localparam int unsigned IrqBusError = 24;  // mip/mie bit and interrupt cause

  // ---------------------------------------------------------------------------------------
  // Performance events, selected by mhpmeventN (value 0 counts nothing).
  // ---------------------------------------------------------------------------------------
  typedef enum logic [6:0] {
    EV_NONE              = 7'd0,
    EV_CYCLES            = 7'd1,
    EV_INSTRET           = 7'd2,
    EV_FETCH_BUBBLE      = 7'd3,   // decode had a free slot and fetch delivered nothing
    EV_ICACHE_MISS       = 7'd4,
    EV_ITLB_MISS         = 7'd5,
    EV_BR_RESOLVED       = 7'd6,
    EV_BR_MISPREDICT     = 7'd7,
    EV_DECODE_REDIRECT   = 7'd8,
    EV_MOP_PAIRED        = 7'd9,   // pairs formed at rename
    EV_MOP_REFUSED       = 7'd10,  // candidate pairs refused, any reason
    EV_MOP_REF_CYCLE     = 7'd11,
    EV_MOP_REF_LASTARR   = 7'd12,
    EV_MOP_REF_SPLIT     = 7'd13,
    EV_RENAME_STALL      = 7'd14,  // rename held by a full ROB, IQ, LQ, SQ or checkpoints
    EV_ROB_FULL          = 7'd15,
    EV_IQ_FULL           = 7'd16,
    EV_LSQ_FULL          = 7'd17,
    EV_ISSUED            = 7'd18,  // issue-queue entries issued
    EV_SCHED_REPLAY      = 7'd19,  // dependents squashed and replayed
    EV_LOAD              = 7'd20,
    EV_STORE             = 7'd21,
    EV_DCACHE_MISS       = 7'd22,
    EV_MSHR_FULL         = 7'd23,  // cycles with every MSHR busy
    EV_BANK_CONFLICT     = 7'd24,
    EV_STLF              = 7'd25,  // loads forwarded from the store queue
    EV_ORDER_VIOLATION   = 7'd26,
    EV_DTLB_MISS         = 7'd27,
    EV_PAGE_WALK         = 7'd28,
    EV_EXCEPTION         = 7'd29,
    EV_INTERRUPT         = 7'd30,
    EV_AXI_READ_BEAT     = 7'd31,
    EV_AXI_WRITE_BEAT    = 7'd32,
    EV_WRITEBACK         = 7'd33,  // dirty lines written back
    // Front end
    EV_FTQ_FULL          = 7'd34,  // cycles the fetch target queue is full
    EV_ICACHE_PREFETCH   = 7'd35,  // next-line prefetches sent to memory
    EV_BR_MISP_DIR       = 7'd36,  // conditional branches mispredicted in direction
    EV_BR_MISP_TARGET    = 7'd37,  // jumps and taken branches mispredicted in target
    EV_BR_MISP_RETURN    = 7'd38,  // returns mispredicted
    // Back end
    EV_MISP_RECOVERY     = 7'd39,  // cycles from a mispredict's resolution to correct-path issue
    EV_STALL_IQ          = 7'd40,  // rename cycles held by a full issue queue
    EV_DTLB_WALK         = 7'd41,  // walks started for a data-side TLB miss
    EV_REPLAY_MISS       = 7'd42,  // load wakeups withdrawn: the data cache missed
    EV_REPLAY_CONFLICT   = 7'd43,  // ... the data cache did not answer (bank conflict, nack)
    EV_REPLAY_TLB        = 7'd44,  // ... the data TLB missed
    // Memory system
    EV_LQ_FULL           = 7'd45,  // cycles the load queue has no free entry
    EV_SQ_FULL           = 7'd46,  // cycles the store queue has no free entry
    EV_STORESET_WAIT     = 7'd47,  // loads held by the store-set predictor
    EV_STORE_DRAIN_STALL = 7'd48,  // cycles a committed store waits to drain
    EV_MSHR_FULL_LOAD    = 7'd49,  // load misses refused because every MSHR is busy
    EV_MSHR_FULL_STORE   = 7'd50,  // store misses refused because every MSHR is busy
    EV_DC_PREFETCH       = 7'd51,  // data-cache prefetches issued
    EV_DC_PREFETCH_HIT   = 7'd52,  // demand accesses that hit a prefetched line first
    EV_BUS_ERROR         = 7'd53,  // bus errors recorded (precise and imprecise)
    // Top-down accounting of dispatch slots (DecodeWidth a cycle, each in one category)
    EV_TD_DISPATCHED     = 7'd54,  // slots of instructions dispatched by rename
    EV_TD_RECOVERY       = 7'd55,  // empty slots from a kill or flush to the new path
    EV_TD_FRONTEND       = 7'd56,  // empty slots while rename took all it held
    EV_TD_MEMORY         = 7'd57,  // empty slots held by a load/store at the ROB head, LQ, SQ
    EV_TD_CORE           = 7'd58,  // empty slots held by the back end otherwise
    EV_TD_DISP_RECOVERY  = 7'd59   // EV_TD_DISPATCHED + EV_TD_RECOVERY
  } perf_event_e;

  localparam int unsigned NumPerfEvents = 60;

  // Per-cycle increment of every event (0..CommitWidth).
  typedef logic [NumPerfEvents-1:0][2:0] perf_inc_t;

  // ---------------------------------------------------------------------------------------
  // Address/data match triggers (mcontrol6, RISC-V External Debug Support, "Trigger Module")
  // as the ROB (execute) and the load-store unit (load, store) compare them. The enables are
  // already qualified by the privilege, the interrupt enables and debug mode, so an in-flight
  // instruction keeps a valid result: every change of them flushes the pipeline.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    TRIG_MATCH_EQ      = 3'd0,  // value == tdata2
    TRIG_MATCH_NAPOT   = 3'd1,  // value and tdata2 equal above the low bits tdata2 marks
    TRIG_MATCH_GE      = 3'd2,  // value >= tdata2
    TRIG_MATCH_LT      = 3'd3,  // value < tdata2
    TRIG_MATCH_MASK_LO = 3'd4,  // (value[31:0] & tdata2[63:32]) == tdata2[31:0]
    TRIG_MATCH_MASK_HI = 3'd5   // (value[63:32] & tdata2[63:32]) == tdata2[31:0]
  } trig_match_e;

  typedef enum logic [1:0] {
    TRIG_EXECUTE = 2'd0,
    TRIG_LOAD    = 2'd1,
    TRIG_STORE   = 2'd2
  } trig_access_e;

  // mcontrol6.size: the access (or instruction) size a trigger is limited to, 0 for any.
  typedef enum logic [2:0] {
    TRIG_SIZE_ANY = 3'd0,
    TRIG_SIZE_8   = 3'd1,
    TRIG_SIZE_16  = 3'd2,
    TRIG_SIZE_32  = 3'd3,
    TRIG_SIZE_64  = 3'd5
  } trig_size_e;

  typedef struct packed {
    logic        execute;    // enabled for instructions
    logic        load;       // enabled for loads
    logic        store;      // enabled for stores
    logic        select;     // 1: compare the data value, 0: the virtual address
    trig_size_e  size;
    trig_match_e match;
    logic        chain;      // the next trigger fires only if this one matches too
    logic        debug;      // action 1: enter debug mode (else a breakpoint exception)
    xlen_t       tdata2;     // for a sized data compare with match 0..3, its low bits only
    xlen_t       napot_ign;  // NAPOT: the value bits ignored by the compare
  } trig_cfg_t;

  typedef trig_cfg_t [TriggerCount-1:0] trig_set_t;

  // One match bit per trigger, before the chains are applied.
  typedef logic [TriggerCount-1:0] trig_vec_t;

  typedef struct packed {
    logic fire;   // a trigger, or a whole chain, matched
    logic debug;  // ... one with action 1 (it takes priority over action 0)
  } trig_hit_t;

  function automatic trig_size_e trig_mem_size(mem_size_e size);
    unique case (size)
      MEM_B:   return TRIG_SIZE_8;
      MEM_H:   return TRIG_SIZE_16;
      MEM_W:   return TRIG_SIZE_32;
      default: return TRIG_SIZE_64;
    endcase
  endfunction

  // The value of an access of `size` in the low bits, zero-extended.
  function automatic xlen_t trig_data(xlen_t data, mem_size_e size);
    unique case (size)
      MEM_B:   return xlen_t'(data[7:0]);
      MEM_H:   return xlen_t'(data[15:0]);
      MEM_W:   return xlen_t'(data[31:0]);
      default: return data;
    endcase
  endfunction

  // The compare of one trigger on one value.
  function automatic logic trig_compare(trig_match_e match, xlen_t tdata2, xlen_t napot_ign,
                                        xlen_t v);
    unique case (match)
      TRIG_MATCH_EQ:      return v == tdata2;
      TRIG_MATCH_NAPOT:   return ((v ^ tdata2) & ~napot_ign) == '0;
      TRIG_MATCH_GE:      return v >= tdata2;
      TRIG_MATCH_LT:      return v < tdata2;
      TRIG_MATCH_MASK_LO: return (v[31:0] & tdata2[63:32]) == tdata2[31:0];
      default:            return (v[63:32] & tdata2[63:32]) == tdata2[31:0];
    endcase
  endfunction

  // Match bits of the triggers of one kind (address or data compare, `data`) on one access.
  function automatic trig_vec_t trig_vec(trig_set_t cfg, xlen_t value, trig_access_e access,
                                         trig_size_e size, logic data);
    trig_vec_t r;
    for (int unsigned i = 0; i < TriggerCount; i++) begin
      logic en;
      unique case (access)
        TRIG_EXECUTE: en = cfg[i].execute;
        TRIG_LOAD:    en = cfg[i].load;
        default:      en = cfg[i].store;
      endcase
      r[i] = en && (cfg[i].select == data) &&
             ((cfg[i].size == TRIG_SIZE_ANY) || (cfg[i].size == size)) &&
             trig_compare(cfg[i].match, cfg[i].tdata2, cfg[i].napot_ign, value);
    end
    return r;
  endfunction

  // Triggers firing on one instruction from its match bits. A chain is a run of triggers with
  // chain set and the first one after it with chain clear; it fires when all of them match,
  // with the action of its last trigger. Several firing chains with different actions enter
  // debug mode.
  function automatic trig_hit_t trig_chain(trig_set_t cfg, trig_vec_t m);
    trig_hit_t r;
    logic      chain_ok;
    r        = '0;
    chain_ok = 1'b1;
    for (int unsigned i = 0; i < TriggerCount; i++) begin
      if (cfg[i].chain) begin
        chain_ok = chain_ok && m[i];
      end else begin
        if (chain_ok && m[i]) begin
          r.fire  = 1'b1;
          r.debug = r.debug || cfg[i].debug;
        end
        chain_ok = 1'b1;
      end
    end
    return r;
  endfunction

  // Address triggers alone: an execute trigger, or a load/store address chain.
  function automatic trig_hit_t trig_match(trig_set_t cfg, xlen_t addr, trig_access_e access,
                                           trig_size_e size);
    return trig_chain(cfg, trig_vec(cfg, addr, access, size, 1'b0));
  endfunction

endpackage
