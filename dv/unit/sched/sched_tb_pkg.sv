// Scheduler unit bench: the classes of the bench and the constants of its model.
package sched_tb_pkg;
  import wh_cfg_pkg::*;
  import wh_pkg::*;

  // Port classes and broadcast kinds of the scheduler's specification.
  localparam int CLS_ALU = 0;
  localparam int CLS_BRU = 1;
  localparam int CLS_MDU = 2;
  localparam int CLS_LD = 3;
  localparam int CLS_ST = 4;
  localparam int BC_NONE = 0;  // no destination
  localparam int BC_L1 = 1;  // scheduler, select + 1
  localparam int BC_L3 = 2;  // scheduler, select + 3 (multiply)
  localparam int BC_DIV = 3;  // execute bus, after the divider finishes
  localparam int BC_CSR = 4;  // execute bus, select + 2
  localparam int BC_MEM = 5;  // LSU bus of the pipe, select + 4 or later

  localparam int NumPorts = 6;
  localparam int PortMdu = 3;
  localparam int PortMem0 = 4;
  localparam int PortMem1 = 5;
  localparam int OwnBuses = 4;
  localparam int ExtBuses = 3;  // execute bus 0, LSU buses 1 and 2
  localparam int ArchTags = 8;  // tags that are always ready (never allocated)
  localparam longint Pending = 64'sh7fff_ffff_ffff_ffff;

  // A broadcast the bench expects from the scheduler or drives as an execution unit.
  typedef struct {
    longint      cycle;
    int          bus;
    preg_t       tag;
    int unsigned uid;
  } bcast_rec_t;

  function automatic rob_id_t rob_inc(rob_id_t r, int unsigned n);
    rob_id_t x = r;
    for (int unsigned k = 0; k < n; k++) begin
      if (x.idx == RobIdxWidth'(RobEntries - 1)) begin
        x.idx  = '0;
        x.wrap = ~x.wrap;
      end else begin
        x.idx = x.idx + 1'b1;
      end
    end
    return x;
  endfunction

  function automatic int unsigned rob_dist(rob_id_t from, rob_id_t to);
    int unsigned d = 32'(to.idx) + ((from.wrap != to.wrap) ? RobEntries : 0) - 32'(from.idx);
    return d;
  endfunction

  `include "sched_op.sv"
  `include "sched_model.sv"
  `include "sched_gen.sv"
endpackage
