// AXI-side in-flight table of the BIU, system clock domain: for each read and each write ID,
// whether a transaction of that ID is in flight on AXI, decided from the AXI handshakes alone.
// A read ID is in flight from its AR handshake to the end of its burst: the beat with RLAST or
// the beat that completes AxLEN + 1, whichever comes first (the rule of the core-side read
// table). A write ID is in flight from its AW handshake to its B handshake. A response
// handshaken for an ID not in flight is stale (no slave can answer a request it has not
// received): it does not count, and its stale flag goes with it into the response FIFO.
// Latency: r_stale_o and b_stale_o are combinational from the response's ID (a select of a
// registered flag); the table changes at the edge after a handshake.
// Handshakes: the AR, AW, R and B handshakes of the AXI port. A response in the cycle of the
// AR or AW handshake of its ID answers an earlier request (AXI4: a response follows the
// handshake of its request), so it is judged by the table before that handshake counts.
module wh_biu_inflight
  import wh_biu_pkg::*;
(
    input  logic          clk_i,      // sys_clk_i
    input  logic          rst_i,
    // AR and AW handshakes: the request's ID, and for AR its burst length
    input  logic          ar_fire_i,
    input  axi_id_t       ar_id_i,
    input  logic    [7:0] ar_len_i,
    input  logic          aw_fire_i,
    input  axi_id_t       aw_id_i,
    // R handshake: the beat's ID and RLAST, and whether the beat is stale
    input  logic          r_fire_i,
    input  axi_id_t       r_id_i,
    input  logic          r_last_i,
    output logic          r_stale_o,
    // B handshake: the response's ID, and whether it is stale
    input  logic          b_fire_i,
    input  axi_id_t       b_id_i,
    output logic          b_stale_o
);

  logic [NumAxiIds-1:0]      rd_open_q;
  logic [NumAxiIds-1:0]      rd_open_d;
  logic [NumAxiIds-1:0]      wr_open_q;
  logic [NumAxiIds-1:0]      wr_open_d;
  logic [NumAxiIds-1:0][7:0] rd_left_q;  // beats of the burst after the next one
  logic [NumAxiIds-1:0]      rd_final;  // the next beat completes the burst length
  logic                      r_count;  // a beat of a burst in flight
  logic                      r_end;

  // The burst-length test per ID comes from the registers, off the AXI input path; the beat's
  // ID only selects it.
  always_comb begin
    for (int unsigned i = 0; i < NumAxiIds; i++) begin
      rd_final[i] = (rd_left_q[i] == '0);
    end
  end

  assign r_stale_o = !rd_open_q[r_id_i];
  assign b_stale_o = !wr_open_q[b_id_i];
  assign r_count   = r_fire_i && !r_stale_o;
  assign r_end     = r_last_i || rd_final[r_id_i];

  // The flags of the next cycle: an ID is cleared by the end of its transaction and set by its
  // request handshake (which wins; a response in that cycle answers an earlier request).
  function automatic logic [NumAxiIds-1:0] open_next(logic [NumAxiIds-1:0] open, logic close,
                                                     axi_id_t close_id, logic set, axi_id_t set_id);
    logic [NumAxiIds-1:0] next;
    next = open;
    if (close) begin
      next[close_id] = 1'b0;
    end
    if (set) begin
      next[set_id] = 1'b1;
    end
    return next;
  endfunction

  // Read IDs close at the end of the burst, write IDs at the B handshake.
  assign rd_open_d = open_next(rd_open_q, r_count && r_end, r_id_i, ar_fire_i, ar_id_i);
  assign wr_open_d = open_next(wr_open_q, b_fire_i, b_id_i, aw_fire_i, aw_id_i);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
    end else begin
      rd_open_q <= rd_open_d;
      wr_open_q <= wr_open_d;
    end
  end

  // Beats left per read ID: loaded with AxLEN by the AR handshake, counted down per beat
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumAxiIds; i++) begin
      if (ar_fire_i && (ar_id_i == axi_id_t'(i))) begin
        rd_left_q[i] <= ar_len_i;
      end else if (r_count && (r_id_i == axi_id_t'(i))) begin
        rd_left_q[i] <= rd_left_q[i] - 8'd1;
      end
    end
  end

endmodule
