// Watchdog in core cycles: fails the run when nothing retires (and no trap is taken) for
// `hang_cycles` cycles, or when the run passes `max_cycles`.
class wh_watchdog;

  wh_commit_monitor mon;
  longint unsigned hang_cycles = 20000;
  longint unsigned max_cycles = 50_000_000;
  bit fired;
  string reason;

  function new(wh_commit_monitor mon);
    this.mon = mon;
  endfunction

  // One core cycle, called by the bench after the commit monitor's.
  function void tick();
    if (fired) return;
    if (mon.cycles - mon.last_retire_cycle > hang_cycles) begin
      fired = 1'b1;
      reason = $sformatf(
          "watchdog: no retirement for %0d cycles (last at cycle %0d)",
          hang_cycles,
          mon.last_retire_cycle
      );
    end else if (mon.cycles > max_cycles) begin
      fired  = 1'b1;
      reason = $sformatf("watchdog: run exceeded %0d cycles", max_cycles);
    end
  endfunction

endclass
