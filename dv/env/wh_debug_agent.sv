// Debug-request agent: drives debug_req_i, low unless a pulse is requested at a cycle. The
// core's debug mode (halt, resume, single-step) is not built yet, so nothing checks its effect.
class wh_debug_agent;

  virtual wh_tb_irq_if vif;
  longint unsigned request_at = 0;
  int pulse_cycles = 4;
  longint unsigned cycle;

  function new(virtual wh_tb_irq_if vif);
    this.vif = vif;
  endfunction

  task run();
    vif.debug_req <= 1'b0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      vif.debug_req <= request_at != 0 && cycle >= request_at && cycle < request_at + pulse_cycles;
    end
  endtask

endclass
