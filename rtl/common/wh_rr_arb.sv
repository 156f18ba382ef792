// Round-robin arbiter over N requesters.
// Latency: gnt_o is combinational from req_i: the first requester at or after the priority
// pointer, one-hot, zero without a request.
// Handshakes: advance_i high means the current grant was accepted this cycle; the pointer then
// moves to the requester after the granted one. Without advance_i the grant may change with
// req_i but the pointer holds, so a requester that keeps requesting is granted within N
// accepted grants.
module wh_rr_arb #(
    parameter int unsigned N = 2
) (
    input  logic         clk_i,
    input  logic         rst_i,
    input  logic [N-1:0] req_i,
    output logic [N-1:0] gnt_o,
    // The grant of this cycle was accepted
    input  logic         advance_i
);

  // mask_q[i] is set for the requesters at or after the pointer. All clear means pointer 0.
  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] req_masked;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_unmasked;

  if (N < 1) begin : gen_n_check
    $error("wh_rr_arb: N must be at least 1");
  end

  localparam logic [N-1:0] One = 1;

  assign req_masked   = req_i & mask_q;
  assign gnt_masked   = req_masked & (~req_masked + One);
  assign gnt_unmasked = req_i & (~req_i + One);
  assign gnt_o        = (|req_masked) ? gnt_masked : gnt_unmasked;

  // Requesters strictly above the granted one: ~((gnt << 1) - 1). With one requester the
  // pointer stays at 0.
  if (N > 1) begin : gen_mask
    assign mask_d = ~((gnt_o << 1) - One);
  end else begin : gen_single
    assign mask_d = '0;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mask_q <= '0;
    end else if (advance_i && (|req_i)) begin
      mask_q <= mask_d;
    end
  end

endmodule
