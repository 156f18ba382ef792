// Shared state of the BIU bench: the reference memory the clients check reads against, the
// line locks that keep one request per 64-byte line in flight (so every expected value is
// defined), the attributes each request must carry on AXI, and the error-injection rule that
// both the slave model and the clients apply. In the same-line run (same_line) the locks
// allow one read and one write of a line in flight together, from either client, on a pool
// of eight lines: the BIU must hold the later of the two until the earlier has completed, so
// a read checked at its R beats against the memory of the writes completed so far is right
// only if no write of its line overtook it or was overtaken.
package tb_biu_pkg;

  typedef logic [39:0] addr_t;

  localparam addr_t MainBase = 40'h00_8000_0000;
  localparam addr_t DeviceBase = 40'h00_1000_0000;
  localparam int unsigned PoolLines = 64;

  // Reference memory: bytes written by completed (OKAY) writes; others hold their initial
  // value, a function of the address that the slave model's memory starts from too.
  logic [7:0] ref_mem[addr_t];
  bit line_busy[addr_t];
  bit same_line;  // the same-line run: line_reads and line_write lock the lines instead
  int unsigned line_reads[addr_t];  // reads in flight on a line (at most one)
  bit line_write[addr_t];  // a write in flight on a line
  localparam int unsigned SameLinePool = 8;
  // Attributes of the read and of the write in flight on a line: {cacheable, instr, priv}.
  logic [2:0] line_attr_rd[addr_t];
  logic [2:0] line_attr_wr[addr_t];

  function automatic logic [7:0] init_byte(addr_t addr);
    return addr[7:0] ^ addr[15:8] ^ 8'h5A;
  endfunction

  function automatic logic [7:0] ref_read(addr_t addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : init_byte(addr);
  endfunction

  function automatic addr_t line_of(addr_t addr);
    return {addr[39:6], 6'b0};
  endfunction

  // Error injection: by the line's pool index. Some lines answer SLVERR on every beat (and
  // B), some DECERR on one beat of a read (the third of a line, the only one of a single
  // transfer) and on B.
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  function automatic logic [1:0] inject_resp(addr_t addr, int unsigned beat, int unsigned len,
                                             bit is_write);
    int unsigned k;
    k = int'(addr[11:6]) + (addr < MainBase ? 64 : 0);
    if (k % 13 == 5) return RespSlvErr;
    if (k % 11 == 7) begin
      if (is_write) return RespDecErr;
      if (beat == ((len == 0) ? 0 : 2)) return RespDecErr;
    end
    return RespOkay;
  endfunction

  // Slave protocol faults on the lines whose pool index is 3 modulo 7 (main memory and
  // device regions alike), each sent in the window after the master has freed the ID and
  // issued it again but before that new request is accepted on AXI:
  // +late_last: a line read leaves RLAST low on its last beat and sends one more beat with
  // RLAST (the BIU ends the burst by its length, with an error; the extra beat is stale);
  // +early_last: a line read has RLAST on beat 0 and sends its remaining beats after it (the
  // BIU ends the burst at beat 0, with an error; the remaining beats are stale);
  // +dup_b: a write gets a second B response (stale).
  bit late_last;
  bit early_last;
  bit dup_b;

  function automatic bit fault_line(addr_t addr);
    return int'(addr[11:6]) % 7 == 3;
  endfunction

  // Whether a read of len + 1 beats at addr gets an RLAST fault.
  function automatic bit rlast_fault(addr_t addr, int unsigned len);
    return (late_last || early_last) && (len != 0) && fault_line(addr);
  endfunction

  // The beat a client sees as the last of a read: the BIU ends a burst at an early RLAST.
  function automatic int unsigned client_last_beat(addr_t addr, int unsigned len);
    return (early_last && rlast_fault(addr, len)) ? 0 : len;
  endfunction

  // Counters for the final report.
  int unsigned errors;
  int unsigned read_beats;
  int unsigned write_beats;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned errors_seen;

  function automatic void fail(string msg);
    $display("tb_biu error at %0t: %s", $time, msg);
    errors++;
  endfunction

endpackage
