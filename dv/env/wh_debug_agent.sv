// Debug-request agent: drives debug_req_i and checks halted_o. A request starts at each cycle
// of `request_at` (in order; +debug_req_at=N1,N2,...) and is held, as the integration guide
// asks of a platform, until the scoreboard reports the halt entry (trace cause 19): the core
// ignores a request seen in debug mode, so one raised while the hart is halted is taken after
// the resume. Checks: halted_o rises within `halt_bound` cycles of requesting (cycles spent
// halted for another entry are not counted), within `edge_bound` cycles of any entry the
// trace shows, and falls within `edge_bound` cycles of a DRET's retirement.
class wh_debug_agent;

  virtual wh_tb_irq_if vif;
  longint unsigned request_at[$];
  longint unsigned halt_bound = 5000;
  int edge_bound = 8;
  longint unsigned cycle;
  // Requests started and halts taken (the scoreboard accepts a halt entry only while
  // requests_issued > halts_taken).
  int requests_issued;
  int halts_taken;
  int errors;
  string reason;
  protected bit requesting;
  protected longint unsigned wait_cycles;
  protected int rise_due;  // cycles left for halted_o to rise after an entry, -1 none
  protected int fall_due;  // cycles left for halted_o to fall after a DRET, -1 none

  function new(virtual wh_tb_irq_if vif);
    this.vif = vif;
    rise_due = -1;
    fall_due = -1;
  endfunction

  // Parses "N1,N2,..." (decimal) into request cycles.
  static function void parse_list(string text, ref longint unsigned out[$]);
    int start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) out.push_back(text.substr(start, i - 1).atoi());
        start = i + 1;
      end
    end
  endfunction

  protected function void error(string msg);
    errors++;
    if (reason == "") reason = msg;
    $display("DEBUG-AGENT-ERROR %0t %s", $time, msg);
  endfunction

  // From the scoreboard: a halt entry was checked.
  function void halt_taken();
    halts_taken++;
    requesting  = 1'b0;
    wait_cycles = 0;
  endfunction

  // From the scoreboard: a debug-mode entry (any cause) or a DRET retired.
  function void entry_seen();
    rise_due = edge_bound;
  endfunction

  function void dret_seen();
    fall_due = edge_bound;
  endfunction

  task run();
    vif.debug_req <= 1'b0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!requesting && request_at.size() > 0 && cycle >= request_at[0]) begin
        void'(request_at.pop_front());
        requesting = 1'b1;
        requests_issued++;
        wait_cycles = 0;
      end
      if (requesting && vif.halted !== 1'b1 && ++wait_cycles > halt_bound) begin
        error($sformatf("halted_o did not rise within %0d cycles of the halt request", halt_bound));
        requesting = 1'b0;
      end
      if (rise_due >= 0) begin
        if (vif.halted === 1'b1) rise_due = -1;
        else if (rise_due-- == 0) error("halted_o did not rise after a debug-mode entry");
      end
      if (fall_due >= 0) begin
        if (vif.halted === 1'b0) fall_due = -1;
        else if (fall_due-- == 0) error("halted_o did not fall after DRET");
      end
      vif.debug_req <= requesting;
    end
  endtask

endclass
