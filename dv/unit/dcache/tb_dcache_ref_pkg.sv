// Reference model of the data-cache bench: the architectural memory as seen by the ports.
//
// Every 8-byte word keeps the history of values written through the store port since the
// last reset, each with the cycle of its response. A load requested in cycle T must return
// the value of the last write answered before T; a write answered in T or T+1 overlaps the
// load (the cache may order it either way), so its value is accepted too. A word not written
// since the last reset holds what the bus memory (`bus_mem`, kept by tb_mem_slave) holds; a
// reset loses the cache's dirty data, so reset_history() falls back to bus_mem for all words.
// A write may take effect over several cycles (a cache-block operation between its acceptance
// and its answer, recorded when it is accepted): a load requested in that span may return
// the old or the new value.
// Memory starts from init_byte().
package tb_dcache_ref_pkg;

  typedef struct {
    int unsigned     first;  // first cycle in which the write may be seen
    int unsigned     r;
    longint unsigned value;
  } wr_t;

  wr_t hist[longint unsigned][$];
  byte unsigned bus_mem[longint unsigned];

  // Error windows: a cacheable range of four lines and a device range of one line.
  localparam longint unsigned ErrMemLo = 64'h8010_0000;
  localparam longint unsigned ErrMemHi = 64'h8010_00ff;
  localparam longint unsigned ErrDevLo = 64'h1000_0000;
  localparam longint unsigned ErrDevHi = 64'h1000_003f;

  function automatic byte unsigned init_byte(longint unsigned a);
    return byte'((a * 37) ^ (a >> 8) ^ 64'h5a);
  endfunction

  // Write-error window: reads succeed; a line write is performed but answered with SLVERR,
  // so that write-back errors are reported without breaking the data checks.
  localparam longint unsigned WbErrLo = 64'h8000_2000;
  localparam longint unsigned WbErrHi = 64'h8000_23ff;
  int unsigned n_wb_err_b;  // B errors the slave gave for the write-error window

  function automatic bit is_wb_err(longint unsigned a);
    return (a >= WbErrLo) && (a <= WbErrHi);
  endfunction

  function automatic bit is_err(longint unsigned a);
    return ((a >= ErrMemLo) && (a <= ErrMemHi)) || ((a >= ErrDevLo) && (a <= ErrDevHi));
  endfunction

  function automatic byte unsigned bus_byte(longint unsigned a);
    return bus_mem.exists(a) ? bus_mem[a] : init_byte(a);
  endfunction

  function automatic longint unsigned init_word(longint unsigned w);
    longint unsigned v = 0;
    for (int i = 0; i < 8; i++) begin
      v[8*i+:8] = bus_byte(w * 8 + longint'(i));
    end
    return v;
  endfunction

  function automatic longint unsigned bus_word(longint unsigned w);
    longint unsigned v = 0;
    for (int i = 0; i < 8; i++) begin
      v[8*i+:8] = bus_byte(w * 8 + longint'(i));
    end
    return v;
  endfunction

  function automatic void reset_history();
    hist.delete();
  endfunction

  // Value of word w seen by a load requested in cycle t
  function automatic longint unsigned word_at(longint unsigned w, int unsigned t);
    longint unsigned v = init_word(w);
    if (hist.exists(w)) begin
      foreach (hist[w][i]) begin
        if (hist[w][i].r < t) begin
          v = hist[w][i].value;
        end
      end
    end
    return v;
  endfunction

  function automatic longint unsigned word_now(longint unsigned w);
    return word_at(w, 32'hffff_ffff);
  endfunction

  function automatic bit word_ok(longint unsigned w, int unsigned t, longint unsigned v);
    if (word_at(w, t) == v) begin
      return 1'b1;
    end
    if (hist.exists(w)) begin
      foreach (hist[w][i]) begin
        if ((hist[w][i].r >= t) && (hist[w][i].first <= t + 1) && (hist[w][i].value == v)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Write bytes of word w selected by mask, answered in cycle r
  function automatic void write(longint unsigned w, int unsigned r, longint unsigned data,
                                logic [7:0] mask);
    write_span(w, r, r, data, mask);
  endfunction

  // A whole-word write accepted in cycle first and not answered yet: seen or not by a load
  // from then on, until write_done gives its answer cycle and final value
  function automatic void write_pending(longint unsigned w, int unsigned first,
                                        longint unsigned data);
    write_span(w, first, 32'hffff_ffff, data, 8'hff);
  endfunction

  function automatic void write_done(longint unsigned w, int unsigned r, longint unsigned data);
    hist[w][$].r     = r;
    hist[w][$].value = data;
  endfunction

  // The same, visible from cycle first on
  function automatic void write_span(longint unsigned w, int unsigned first, int unsigned r,
                                     longint unsigned data, logic [7:0] mask);
    wr_t e;
    longint unsigned v = word_now(w);
    for (int i = 0; i < 8; i++) begin
      if (mask[i]) begin
        v[8*i+:8] = data[8*i+:8];
      end
    end
    e.first = first;
    e.r     = r;
    e.value = v;
    hist[w].push_back(e);
  endfunction

endpackage
