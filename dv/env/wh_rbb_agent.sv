// remote_bitbang agent: hands the core's JTAG pins to a debugger (OpenOCD's remote_bitbang
// adapter) through the bench's TCP server (dv/tb/wh_jtag_rbb.c). Each pin write is held for
// `hold_ps` of simulated time: tck at most 1 / (2 * hold_ps), 100 MHz, the rate at which the
// bench's own JTAG driver runs the debug tests (the simulated time per request sets the wall
// time of a debugger session). While no request is waiting the core runs `idle_cycles`
// cycles before the server is asked again. trst comes from the reset requests; srst is not
// connected (the debugger resets the hart through ndmreset). `quit` is set when the debugger
// sends Q or closes the connection.
class wh_rbb_agent;

  virtual wh_tb_jtag_if vif;
  int port;
  int unsigned hold_ps = 5000;
  int unsigned idle_cycles = 16;
  bit quit;
  longint unsigned requests;

  function new(virtual wh_tb_jtag_if vif, int port);
    this.vif  = vif;
    this.port = port;
  endfunction

  task run();
    int c;
    vif.tck = 1'b0;
    vif.tms = 1'b1;
    vif.tdi = 1'b0;
    vif.trst_n = 1'b1;
    if (wh_rbb_open(port) != 0) begin
      $display("RBB cannot open port %0d", port);
      quit = 1'b1;
      return;
    end
    while (!quit) begin
      c = wh_rbb_next();
      if (c != RbbNone) requests++;
      if (c == RbbNone) begin
        repeat (idle_cycles) @(posedge vif.clk);
      end else if (c >= 0 && c < RbbRead) begin
        vif.tck = c[2];
        vif.tms = c[1];
        vif.tdi = c[0];
        #(hold_ps);
      end else if (c == RbbRead) begin
        wh_rbb_tdo(int'(vif.tdo === 1'b1));
      end else if (c >= RbbReset && c < RbbReset + 4) begin
        vif.trst_n = !c[1];
        #(hold_ps);
      end else if (c == RbbQuit) begin
        quit = 1'b1;
      end
    end
    wh_rbb_close();
    $display("RBB debugger quit after %0d requests", requests);
  endtask

endclass
