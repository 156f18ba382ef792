// Checker for wh_exec, bound by module type: no two write-back sources hold the same
// physical register in a cycle (the bypass select is one-hot and the register-file write
// ports never collide), agu slot 0 has at most one source, a redirect comes with its
// br_kill, the kill mask is non-zero exactly with br_kill, and the memory port blocks pass
// through from the LSU.
module wh_exec_chk
  import wh_pkg::*;
  import wh_exec_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_i,
    input bypass_t  [NumWbSources-1:0] wb_src,
    input logic     [             1:0] mem_live,
    input logic     [             1:0] st_valid,
    input logic                        br_kill,
    input br_mask_t                    kill_mask,
    input logic                        redirect_valid,
    input logic     [             1:0] agu_port_block,
    input logic     [             1:0] issue_port_block
);

  logic wb_collision;

  always_comb begin
    wb_collision = 1'b0;
    for (int unsigned i = 0; i < NumWbSources; i++) begin
      for (int unsigned j = i + 1; j < NumWbSources; j++) begin
        if (wb_src[i].valid && wb_src[j].valid && (wb_src[i].preg == wb_src[j].preg)) begin
          wb_collision = 1'b1;
        end
      end
    end
  end

  ExecWbSourcesDistinct_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !wb_collision);
  ExecAguSlot0OneSource_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(
      {mem_live[0], st_valid[0], st_valid[1]}
  ));
  ExecRedirectWithKill_A :
  assert property (@(posedge clk_i) disable iff (rst_i) redirect_valid |-> br_kill);
  ExecKillMaskWithKill_A :
  assert property (@(posedge clk_i) disable iff (rst_i) br_kill == (kill_mask != '0));
  ExecMemPortBlock_A :
  assert property (@(posedge clk_i) disable iff (rst_i) issue_port_block == agu_port_block);
  ExecKillKnown_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown({br_kill, redirect_valid}));

endmodule
