// Checker for wh_biu, bound by module type. System clock: AR, AW and W keep valid and their
// payload stable until ready; AxBURST is INCR and AxLOCK is 0. Core clock: at most one
// client's AR and AW is accepted per cycle, and R and B reach at most one client per cycle.
// Reset rule (integration guide, "Reset"): the system-clock reset may be asserted without the
// core reset only while no AXI transaction is in flight (the AXI side would lose it and the
// core side wait for it forever): whenever the core side sees the system reset
// (sys_rst_core) outside a core reset, no read or write ID is in flight.
module wh_biu_chk (
    input logic         clk_i,
    input logic         rst_i,
    input logic         sys_clk_i,
    input logic         sys_rst_i,
    input logic         sys_rst_core,
    input logic [  7:0] rd_busy,
    input logic [  7:0] wr_busy,
    input logic [  2:0] ar_ready,
    input logic [  2:0] aw_ready,
    input logic [  2:0] r_valid,
    input logic [  2:0] b_valid,
    input logic         axi_aw_valid_o,
    input logic         axi_aw_ready_i,
    input logic [  2:0] axi_aw_id_o,
    input logic [ 39:0] axi_aw_addr_o,
    input logic [  7:0] axi_aw_len_o,
    input logic [  1:0] axi_aw_burst_o,
    input logic         axi_aw_lock_o,
    input logic         axi_w_valid_o,
    input logic         axi_w_ready_i,
    input logic [127:0] axi_w_data_o,
    input logic [ 15:0] axi_w_strb_o,
    input logic         axi_w_last_o,
    input logic         axi_ar_valid_o,
    input logic         axi_ar_ready_i,
    input logic [  2:0] axi_ar_id_o,
    input logic [ 39:0] axi_ar_addr_o,
    input logic [  7:0] axi_ar_len_o,
    input logic [  1:0] axi_ar_burst_o,
    input logic         axi_ar_lock_o
);

  // System clock domain: AXI4 master rules
  BiuArValidHeld_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i)
    (axi_ar_valid_o && !axi_ar_ready_i) |=> axi_ar_valid_o);
  BiuArPayloadStable_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i)
    (axi_ar_valid_o && !axi_ar_ready_i) |=>
    ($stable(
      axi_ar_id_o
  ) && $stable(
      axi_ar_addr_o
  ) && $stable(
      axi_ar_len_o
  )));
  BiuAwValidHeld_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i)
    (axi_aw_valid_o && !axi_aw_ready_i) |=> axi_aw_valid_o);
  BiuAwPayloadStable_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i)
    (axi_aw_valid_o && !axi_aw_ready_i) |=>
    ($stable(
      axi_aw_id_o
  ) && $stable(
      axi_aw_addr_o
  ) && $stable(
      axi_aw_len_o
  )));
  BiuWValidHeld_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i)
    (axi_w_valid_o && !axi_w_ready_i) |=> axi_w_valid_o);
  BiuWPayloadStable_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i)
    (axi_w_valid_o && !axi_w_ready_i) |=>
    ($stable(
      axi_w_data_o
  ) && $stable(
      axi_w_strb_o
  ) && $stable(
      axi_w_last_o
  )));
  BiuArIncrNoLock_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i)
    axi_ar_valid_o |-> (axi_ar_burst_o == 2'b01 && !axi_ar_lock_o));
  BiuAwIncrNoLock_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i)
    axi_aw_valid_o |-> (axi_aw_burst_o == 2'b01 && !axi_aw_lock_o));

  // Core clock domain: one client per channel and cycle
  BiuArOneClient_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(ar_ready));
  BiuAwOneClient_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(aw_ready));
  BiuROneClient_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(r_valid));
  BiuBOneClient_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(b_valid));

  BiuSysResetIdle_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    sys_rst_core |-> ((rd_busy == '0) && (wr_busy == '0)));

endmodule
