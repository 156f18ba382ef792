// Write-strobe lane monitor of the BIU bench's AXI port (AMBA AXI4 specification, "Narrow
// transfers" and "Write strobes"): the byte lanes a write beat may strobe follow from the
// burst's start address and size. For an INCR burst of 2^size bytes a beat, beat 0 may use the
// lanes from the start address up to the end of its size-aligned container; beat n > 0 the
// 2^size lanes of aligned address + n * 2^size. A strobe outside them is a protocol error (a
// master that sends the wrong address, or clears its low bits, on a narrow write).
// W beats carry no ID in AXI4 and follow the AW handshakes in order; a W beat may come before
// its AW, so both sides are queued. Both queues drop at a system reset (the transfers in
// flight are dropped with it).
module tb_biu_axi_lanes
  import tb_biu_pkg::*;
(
    input logic        clk_i,
    input logic        rst_i,
    // AW channel
    input logic        aw_valid_i,
    input logic        aw_ready_i,
    input logic [39:0] aw_addr_i,
    input logic [ 2:0] aw_size_i,
    // W channel
    input logic        w_valid_i,
    input logic        w_ready_i,
    input logic [15:0] w_strb_i,
    input logic        w_last_i
);

  localparam int unsigned BusBytes = 16;

  typedef struct {
    logic [39:0] addr;
    int unsigned size;
  } aw_rec_t;

  typedef struct {
    logic [15:0] strb;
    bit          last;
  } w_rec_t;

  aw_rec_t     aw_q [$];
  w_rec_t      w_q  [$];
  int unsigned beat;

  // The lanes beat n of a burst may strobe (AXI4, "Narrow transfers").
  function automatic logic [15:0] lanes(aw_rec_t aw, int unsigned n);
    longint unsigned        nbytes;
    longint unsigned        aligned;
    longint unsigned        addr_n;
    int unsigned            lower;
    int unsigned            upper;
    logic            [15:0] m;
    nbytes  = 64'(1) << aw.size;
    aligned = (64'(aw.addr) >> aw.size) << aw.size;
    if (n == 0) begin
      lower = int'(64'(aw.addr) & (BusBytes - 1));
      upper = int'((aligned + nbytes - 1) & (BusBytes - 1));
    end else begin
      addr_n = aligned + 64'(n) * nbytes;
      lower  = int'(addr_n & (BusBytes - 1));
      upper  = lower + int'(nbytes) - 1;
    end
    m = '0;
    for (int unsigned i = lower; i <= upper && i < BusBytes; i++) m[i] = 1'b1;
    return m;
  endfunction

  always @(posedge clk_i) begin
    if (rst_i) begin
      aw_q.delete();
      w_q.delete();
      beat = 0;
    end else begin
      if (aw_valid_i && aw_ready_i) aw_q.push_back('{addr: aw_addr_i, size: int'(aw_size_i)});
      if (w_valid_i && w_ready_i) w_q.push_back('{strb: w_strb_i, last: w_last_i});
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        w_rec_t        w;
        logic   [15:0] ok;
        w  = w_q.pop_front();
        ok = lanes(aw_q[0], beat);
        if ((w.strb & ~ok) != '0) begin
          fail($sformatf(
               "W beat %0d of AW %h size %0d: strobes %h outside lanes %h",
               beat,
               aw_q[0].addr,
               aw_q[0].size,
               w.strb,
               ok
               ));
        end
        if (w.last) begin
          void'(aw_q.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
    end
  end

endmodule
