// Encodings and widths of the instruction trace ingress port ("Efficient Trace for RISC-V",
// "Instruction Trace Interface"): the 4-bit itype (full jump classification), the 3-bit
// privilege with debug mode, and the port's parameters for the multiple-retirement
// interface. Widths are fixed so that the port is the same in every configuration but for
// its number of blocks (CommitWidth).
package wh_etrace_pkg;

  localparam int unsigned ItypeWidth = 4;  // itype_width_p
  localparam int unsigned IretireWidth = 4;  // iretire_width_p: halfwords of a block
  localparam int unsigned IlastsizeWidth = 1;  // ilastsize_width_p: 2^ilastsize halfwords
  localparam int unsigned IaddrWidth = 64;  // iaddress_width_p (virtual addresses)
  localparam int unsigned EcauseWidth = 5;  // ecause_width_p
  localparam int unsigned PrivWidth = 3;  // privilege_width_p
  localparam int unsigned ContextWidth = 16;  // context_width_p: satp.ASID in bits 15:0
  localparam int unsigned SatpAsidLsb = 44;  // satp.ASID is bits 59:44 (RV64)

  typedef enum logic [ItypeWidth-1:0] {
    ITYPE_NONE           = 4'd0,   // last instruction of the block is none of the below
    ITYPE_EXCEPTION      = 4'd1,   // an exception traps after the block
    ITYPE_INTERRUPT      = 4'd2,   // an interrupt (or a debug-mode entry) traps after it
    ITYPE_TRAP_RETURN    = 4'd3,   // MRET, SRET, DRET
    ITYPE_NOT_TAKEN      = 4'd4,   // conditional branch, not taken
    ITYPE_TAKEN          = 4'd5,   // conditional branch, taken
    ITYPE_UNINF_CALL     = 4'd8,   // JALR linking x1 or x5, rs1 not x0
    ITYPE_INF_CALL       = 4'd9,   // JAL (or JALR from x0) linking x1 or x5
    ITYPE_UNINF_JUMP     = 4'd10,  // JALR x0 from a register other than x0, x1, x5
    ITYPE_INF_JUMP       = 4'd11,  // JAL x0, C.J, JALR x0 from x0
    ITYPE_COROUTINE_SWAP = 4'd12,  // JALR x1, x5 and JALR x5, x1 (C.JALR x5)
    ITYPE_RETURN         = 4'd13,  // JALR from x1 or x5 linking neither
    ITYPE_OTHER_UNINF    = 4'd14,  // JALR linking another register, rs1 not x0
    ITYPE_OTHER_INF      = 4'd15   // JAL (or JALR from x0) linking another register
  } itype_e;

  localparam logic [PrivWidth-1:0] PrivDebug = 3'd4;  // debug mode

endpackage
