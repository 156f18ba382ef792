// Checker of the core-side response routing of wh_biu_read and wh_biu_write, bound by module
// type: a response popped with its stale flag set (its ID was not in flight on AXI at its
// handshake) reaches no client and raises the protocol-error pulse.
module wh_biu_stale_chk (
    input logic clk_i,
    input logic rst_i,
    input logic pop,       // a response leaves its FIFO
    input logic stale,     // its stale flag
    input logic deliver,   // a client gets it in the next cycle
    input logic proto_err
);

  BiuStaleDropped_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (pop && stale) |-> !deliver);
  BiuStaleReported_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (pop && stale) |-> proto_err);

endmodule
