// Bench side of the core's AXI4 master port (sys_clk_i domain), driven by the AXI slave agent.
// rst is the AXI fabric's reset (the system reset or the core's ndmreset_o), for the protocol
// checker.
interface wh_tb_axi_if (
    input logic clk
);
  logic         rst;
  logic         aw_valid;
  logic         aw_ready;
  logic [  2:0] aw_id;
  logic [ 39:0] aw_addr;
  logic [  7:0] aw_len;
  logic [  2:0] aw_size;
  logic [  1:0] aw_burst;
  logic         aw_lock;
  logic [  3:0] aw_cache;
  logic [  2:0] aw_prot;
  logic         w_valid;
  logic         w_ready;
  logic [127:0] w_data;
  logic [ 15:0] w_strb;
  logic         w_last;
  logic         b_valid;
  logic         b_ready;
  logic [  2:0] b_id;
  logic [  1:0] b_resp;
  logic         ar_valid;
  logic         ar_ready;
  logic [  2:0] ar_id;
  logic [ 39:0] ar_addr;
  logic [  7:0] ar_len;
  logic [  2:0] ar_size;
  logic [  1:0] ar_burst;
  logic         ar_lock;
  logic [  3:0] ar_cache;
  logic [  2:0] ar_prot;
  logic         r_valid;
  logic         r_ready;
  logic [  2:0] r_id;
  logic [127:0] r_data;
  logic [  1:0] r_resp;
  logic         r_last;
endinterface
