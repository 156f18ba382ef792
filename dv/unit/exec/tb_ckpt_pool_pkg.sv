// Branch checkpoints as the benches of the execute block model them, written from the
// architecture document ("Timing rules that cross units", "Branch masks"): the checkpointed
// branches in flight in program order, each owning one checkpoint number; the mask of a new
// operation is the set of their bits; a checkpoint that a kill or resolve broadcast of cycle
// C frees is allocated again no earlier than C+1.
package tb_ckpt_pool_pkg;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  class tb_ckpt_pool;
    int     active [          $];  // checkpoint numbers of the branches in flight, oldest first
    longint free_at[BranchCkpts];  // first cycle a checkpoint may be allocated again

    function new();
      foreach (free_at[c]) free_at[c] = 0;
    endfunction

    // Mask of an operation renamed now: every checkpointed branch in flight is older.
    function br_mask_t mask();
      br_mask_t m;
      m = '0;
      foreach (active[a]) m[active[a]] = 1'b1;
      return m;
    endfunction

    // No checkpoint can be allocated in cycle: all are owned, or freed by this cycle's
    // broadcast.
    function bit full(longint cycle);
      for (int n = 0; n < BranchCkpts; n++) begin
        if (free_at[n] <= cycle && !(n inside {active})) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Allocates a random free checkpoint for a new (youngest) branch; -1 when none is free.
    function int alloc(longint cycle);
      int candidates[$];
      int c;
      for (int n = 0; n < BranchCkpts; n++) begin
        if (free_at[n] <= cycle && !(n inside {active})) candidates.push_back(n);
      end
      if (candidates.size() == 0) return -1;
      c = candidates[$urandom_range(candidates.size()-1)];
      active.push_back(c);
      return c;
    endfunction

    // The branch owning checkpoint c leaves (resolved or killed) in the broadcast of cycle.
    function void free_ckpt(int c, longint cycle);
      foreach (active[a]) begin
        if (active[a] == c) begin
          active.delete(a);
          break;
        end
      end
      free_at[c] = cycle + 1;
    endfunction

    // Releases every checkpoint whose bit is in m.
    function void free_mask(br_mask_t m, longint cycle);
      for (int n = 0; n < BranchCkpts; n++) begin
        if (m[n]) free_ckpt(n, cycle);
      end
    endfunction

    // A random branch in flight mispredicts in the broadcast of cycle: its bit, now and then
    // with the bit of a younger one that mispredicted in the same cycle. It and every younger
    // branch leave. Returns the kill mask (zero when no branch is in flight).
    function br_mask_t kill_random(longint cycle);
      br_mask_t m;
      int       k;
      m = '0;
      if (active.size() == 0) return m;
      k = $urandom_range(active.size() - 1);
      m[active[k]] = 1'b1;
      if (k + 1 < active.size() && $urandom_range(3) == 0) begin
        m[active[$urandom_range(active.size()-1, k+1)]] = 1'b1;
      end
      while (active.size() > k) begin
        free_at[active[active.size()-1]] = cycle + 1;
        void'(active.pop_back());
      end
      return m;
    endfunction

    // The branch at position k of the branches in flight (0 the oldest) mispredicts in the
    // broadcast of cycle: it and every younger branch leave. Returns its bit.
    function br_mask_t kill_at(int k, longint cycle);
      br_mask_t m;
      m = '0;
      m[active[k]] = 1'b1;
      while (active.size() > k) begin
        free_at[active[active.size()-1]] = cycle + 1;
        void'(active.pop_back());
      end
      return m;
    endfunction

    // A random branch in flight resolves as predicted in the broadcast of cycle; zero when
    // none is in flight.
    function br_mask_t resolve_random(longint cycle);
      br_mask_t m;
      int       c;
      m = '0;
      if (active.size() == 0) return m;
      c = active[$urandom_range(active.size()-1)];
      m[c] = 1'b1;
      free_ckpt(c, cycle);
      return m;
    endfunction

    // flush_all in cycle: every branch leaves.
    function void flush(longint cycle);
      foreach (active[a]) free_at[active[a]] = cycle + 1;
      active.delete();
    endfunction
  endclass

endpackage
