// Commit trace, one retirement group per cycle, registered at the ROB's output. Slot fields
// give what a trace encoder needs to rebuild the instruction stream (following the
// instruction trace ingress port of the RISC-V Efficient Trace specification: itype, iaddr,
// iretire, ilastsize, cause, tval, priv) plus the architectural effects a checker compares:
// the destination register written (its number; register values are not carried) and the
// memory write of the group's store (at most one per group).
interface wh_trace_if;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  // Per-group
  logic                              valid;  // at least one instruction retired or a trap
  logic      [            2:0]       iretire;  // instructions retired this cycle
  logic                              trap;  // an exception or interrupt was taken this cycle
  logic                              interrupt;
  logic      [            4:0]       cause;
  xlen_t                             tval;
  xlen_t                             trap_pc;  // PC of the excepting or interrupted instruction
  priv_e                             priv;  // privilege the group retired in
  // Per-slot, contiguous from slot 0
  logic      [CommitWidth-1:0]       slot_valid;
  xlen_t     [CommitWidth-1:0]       slot_pc;
  logic      [CommitWidth-1:0][31:0] slot_instr;
  logic      [CommitWidth-1:0]       slot_rvc;
  logic      [CommitWidth-1:0][ 3:0] slot_itype;  // E-Trace itype: 0 none, 4 not taken, 5 taken
  logic      [CommitWidth-1:0]       slot_rd_valid;
  areg_t     [CommitWidth-1:0]       slot_rd;
  // Store of the group
  logic                              mem_valid;
  logic      [            1:0]       mem_slot;
  xlen_t                             mem_addr;
  logic      [           63:0]       mem_data;
  mem_size_e                         mem_size;

  modport rob(
      output valid,
      output iretire,
      output trap,
      output interrupt,
      output cause,
      output tval,
      output trap_pc,
      output priv,
      output slot_valid,
      output slot_pc,
      output slot_instr,
      output slot_rvc,
      output slot_itype,
      output slot_rd_valid,
      output slot_rd,
      output mem_valid,
      output mem_slot,
      output mem_addr,
      output mem_data,
      output mem_size
  );
  modport monitor(
      input valid,
      input iretire,
      input trap,
      input interrupt,
      input cause,
      input tval,
      input trap_pc,
      input priv,
      input slot_valid,
      input slot_pc,
      input slot_instr,
      input slot_rvc,
      input slot_itype,
      input slot_rd_valid,
      input slot_rd,
      input mem_valid,
      input mem_slot,
      input mem_addr,
      input mem_data,
      input mem_size
  );
endinterface
