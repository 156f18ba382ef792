// Scheduler to execute: per issue port, the operation leaving the payload RAM in its
// register-read stage (the cycle after select). Port order: 0 ALU0, 1 ALU1, 2 BRU, 3 MDU,
// 4 MEM0 (loads, stores, AMOs), 5 MEM1 (loads). On ALU0, ALU1 and BRU a pair arrives as its
// head in `uop` with `is_pair` set and its tail in `tail` (a store tail on ALU0 and ALU1
// only); the lane executes the head this cycle + 1 and the tail the cycle after, and the
// scheduler selects nothing for that port in the cycle after a pair's select. `port_block`
// from the units stops select for a port in the cycle it is high (a divide result waiting for
// the MDU write-back, a memory pipe taken by a replayed load). `div_busy` stops the select of
// divides only, while the divider holds an operation. `st_addr` and `st_data` name the parts
// a store on MEM0 carries (its address from rs1, its data from rs2); both are high for every
// other MEM0 operation.
interface wh_issue_if;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  logic      [IssuePorts-1:0] valid;
  exec_uop_t [IssuePorts-1:0] uop;
  logic      [           2:0] is_pair;  // ALU0, ALU1, BRU only
  exec_uop_t [           2:0] tail;
  logic      [IssuePorts-1:0] port_block;
  logic                       div_busy;  // divider occupied: no divide is selected
  logic                       st_addr;  // MEM0: the operation carries a store address
  logic                       st_data;  // MEM0: the operation carries store data

  modport sched(
      output valid,
      output uop,
      output is_pair,
      output tail,
      output st_addr,
      output st_data,
      input port_block,
      input div_busy
  );
  modport exec(
      input valid,
      input uop,
      input is_pair,
      input tail,
      input st_addr,
      input st_data,
      output port_block,
      output div_busy
  );
endinterface
