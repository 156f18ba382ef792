// Load-store unit: operation records carried down the memory pipes, queue entry states,
// store-queue search results, and the byte-lane helpers shared by the pipes and the queues.
package wh_lsu_pkg;

  import wh_pkg::*;
  import wh_cfg_pkg::*;

  localparam int unsigned LsuPipes = 2;
  localparam int unsigned PageOffsetBits = 12;  // 4 KiB pages: untranslated address bits
  localparam int unsigned LsuLineBits = $clog2(LineBytes);  // offset of a line (cache block)
  localparam int unsigned LsuWordBits = 3;  // offset of an 8-byte word
  // Cache-block operation controls in menvcfg and senvcfg (privileged specification,
  // "Machine Environment Configuration Register"): CBIE 5:4, CBCFE 6, CBZE 7.
  localparam int unsigned EnvcfgCbieLo = 4;
  localparam int unsigned EnvcfgCbcfe = 6;
  localparam int unsigned EnvcfgCbze = 7;
  localparam logic [1:0] CbieIllegal = 2'b00;
  localparam logic [1:0] CbieFlush = 2'b01;
  // satp.MODE (bits 63:60); Bare: no translation
  localparam int unsigned SatpModeLsb = 60;
  localparam logic [3:0] SatpModeBare = 4'd0;
  localparam int unsigned LsuMshrBits = (DcacheMshrs > 1) ? $clog2(DcacheMshrs) : 1;

  typedef logic [LsuMshrBits-1:0] lsu_mshr_t;

  // Cache-block operations allowed at the present privilege by menvcfg and senvcfg, and
  // cbo.inval performed as a flush (inval_wb)
  typedef struct packed {
    logic clean;
    logic zero;
    logic inval;
    logic inval_wb;
  } cbo_ok_t;

  // Exception of a firing trigger chain (RISC-V External Debug Support, "Trigger Module"):
  // action 1 enters debug mode, action 0 is a breakpoint exception.
  function automatic exc_cause_e trig_cause(logic debug);
    return debug ? EXC_TRIGGER_DEBUG : EXC_BREAKPOINT;
  endfunction

  // Store-set predictor (Chrysos and Emer): SSIT index from the instruction address, store-set
  // ID naming an LFST entry, and the period of the table clear.
  localparam int unsigned SsitIdxBits = (SsitEntries > 1) ? $clog2(SsitEntries) : 1;
  localparam int unsigned SsidBits = (LfstEntries > 1) ? $clog2(LfstEntries) : 1;
  localparam int unsigned SsClearPeriodLog = 20;

  typedef logic [SsitIdxBits-1:0] ssit_idx_t;

  typedef struct packed {
    logic                valid;
    logic [SsidBits-1:0] id;
  } ssit_entry_t;

  // Predicted producer of a load: the last fetched store of its set at allocation.
  typedef struct packed {
    logic    valid;
    sq_idx_t idx;
    rob_id_t rob;
  } ss_dep_t;

  // What occupies a pipe stage. Replays re-enter the address stage from a queue with their
  // virtual address; a result carries the value of an operation performed at the ROB head.
  typedef enum logic [2:0] {
    LK_LOAD         = 3'd0,
    LK_STORE        = 3'd1,  // stores, AMO, SC (pipe 0)
    LK_REPLAY_LOAD  = 3'd2,
    LK_REPLAY_STORE = 3'd3,
    LK_RESULT       = 3'd4
  } lsu_kind_e;

  typedef struct packed {
    lsu_kind_e kind;
    op_e       op;
    mem_size_e size;
    logic      mem_signed;
    logic      rd_valid;
    preg_t     rd_preg;
    rob_id_t   rob_id;
    br_mask_t  br_mask;     // unresolved older branches, kept current in every stage
    lq_idx_t   lq_idx;
    sq_idx_t   sq_idx;
    logic      dirty_ok;    // a store that waited for the ROB head: may set D, flushes after
  } lsu_op_t;

  // Load queue entry states.
  typedef enum logic [3:0] {
    LQ_FREE      = 4'd0,
    LQ_ALLOC     = 4'd1,  // allocated, not executed yet
    LQ_INFLIGHT  = 4'd2,  // in a pipe
    LQ_WAIT_TLB  = 4'd3,  // DTLB miss: waits for a walk to finish
    LQ_WAIT_ST   = 4'd4,  // waits for an older store (address unknown, or partial overlap)
    LQ_WAIT_FILL = 4'd5,  // data-cache miss: waits for its MSHR
    LQ_RETRY     = 4'd6,  // ready to replay on its pipe
    LQ_WAIT_HEAD = 4'd7,  // device load or LR: performed when oldest
    LQ_HEAD      = 4'd8,  // being performed through the store port
    LQ_DONE      = 4'd9   // completed, freed at commit
  } lq_state_e;

  // Store-queue search verdict for a load, from the youngest older store that matters.
  typedef enum logic [2:0] {
    SQV_NONE  = 3'd0,  // no older store overlaps: the cache data stands
    SQV_FWD   = 3'd1,  // the youngest overlapping older store covers every byte
    SQV_ADDR  = 3'd2,  // the predicted producer has no address yet
    SQV_DRAIN = 3'd3,  // partial overlap (or an AMO/SC): wait until that store has drained
    SQV_DATA  = 3'd4   // the covering store has its address but not its data yet: wait for it
  } sq_verdict_e;

  // Outcome of a load in the response stage, applied to its load-queue entry.
  typedef struct packed {
    logic      valid;
    lq_idx_t   idx;
    lq_state_e state;
    lsu_mshr_t mshr;
    sq_idx_t   wait_idx;
    rob_id_t   wait_rob;
    logic      wait_drain;
    logic      wait_data;   // ... for the store's data (its address is known)
    logic      data;        // the load obtained its value (cache or store queue)
    logic      fwd;         // ... from the store queue, from the uncommitted store wait_rob names
    logic      bus_err;     // the refill of its line failed: replay to an access fault
  } lq_update_t;

  // Byte mask of an access within its 8-byte word.
  function automatic logic [7:0] byte_mask(mem_size_e size, logic [2:0] off);
    logic [7:0] m;
    unique case (size)
      MEM_B:   m = 8'h01;
      MEM_H:   m = 8'h03;
      MEM_W:   m = 8'h0f;
      default: m = 8'hff;
    endcase
    return m << off;
  endfunction

  // An access is misaligned when its address is not a multiple of its size.
  function automatic logic misaligned(mem_size_e size, logic [2:0] off);
    logic m;
    unique case (size)
      MEM_B:   m = 1'b0;
      MEM_H:   m = off[0];
      MEM_W:   m = |off[1:0];
      default: m = |off;
    endcase
    return m;
  endfunction

  // Value of a load from its 8-byte word: shifted down by the offset, then sign or zero
  // extended from the access size.
  function automatic xlen_t load_extend(logic [63:0] word, logic [2:0] off, mem_size_e size,
                                        logic sgn);
    logic  [63:0] v;
    xlen_t        r;
    v = word >> {off, 3'b000};
    unique case (size)
      MEM_B:   r = {{56{sgn && v[7]}}, v[7:0]};
      MEM_H:   r = {{48{sgn && v[15]}}, v[15:0]};
      MEM_W:   r = {{32{sgn && v[31]}}, v[31:0]};
      default: r = v;
    endcase
    return r;
  endfunction

  function automatic logic op_is_amo(op_e op);
    return (op == OP_AMOSWAP) || (op == OP_AMOADD) || (op == OP_AMOXOR) ||
           (op == OP_AMOAND) || (op == OP_AMOOR) || (op == OP_AMOMIN) ||
           (op == OP_AMOMAX) || (op == OP_AMOMINU) || (op == OP_AMOMAXU);
  endfunction

endpackage
