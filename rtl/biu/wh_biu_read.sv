// BIU read path, core clock domain: AR arbitration and ID allocation, R routing.
// Latency: a client's AR is accepted combinationally (ar_ready_o) and enters the AR FIFO at
// the next edge; an R beat popped from the R FIFO in cycle T is presented to its client from
// registers in T+1.
// Handshakes: AR valid/ready per client; the grant of the round-robin arbiter is accepted
// when an ID is free and the AR FIFO has room. R is popped whenever present (clients always
// accept R), routed by the ID table, and the ID is freed with the last beat by the burst
// length. Protocol errors: a beat marked stale (its ID not in flight on AXI) or whose ID is
// not in flight in the table is dropped; a beat whose RLAST disagrees with the burst length
// ends the burst at once (delivered as the last beat, with an error, so the client finishes
// and faults); either raises proto_err_o with the ID.
// Ordering: AXI does not order a read after a write on the other channel, so a client's AR
// is not arbitrated while a write of its line is in flight (wr_busy_i, until its B is
// popped); the write path holds a write of a line while a read of it is in flight (rd_*_o).
module wh_biu_read
  import wh_biu_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_i,
    // Client AR requests
    input  logic        [NumClients-1:0] ar_valid_i,
    input  biu_req_t                     ar_req_i        [NumClients],
    output logic        [NumClients-1:0] ar_ready_o,
    // AR FIFO push side
    output logic                         ar_push_valid_o,
    input  logic                         ar_push_ready_i,
    output biu_ax_t                      ar_push_data_o,
    // R FIFO pop side
    input  logic                         r_pop_valid_i,
    output logic                         r_pop_ready_o,
    input  biu_r_t                       r_pop_data_i,
    // R beats to the clients (the beat is shared, the valid is per client)
    output logic        [NumClients-1:0] r_valid_o,
    output biu_r_beat_t                  r_beat_o,
    // Performance event: an R beat delivered this cycle
    output logic                         read_beat_o,
    // Protocol error (one-cycle pulse) and the ID of the beat
    output logic                         proto_err_o,
    output axi_id_t                      proto_id_o,
    // Read-after-write ordering: writes in flight in, reads in flight and accepted out
    input  logic        [ NumAxiIds-1:0] wr_busy_i,
    input  biu_line_t                    wr_line_i       [ NumAxiIds],
    output logic        [ NumAxiIds-1:0] rd_busy_o,
    output biu_line_t                    rd_line_o       [ NumAxiIds],
    output logic                         rd_accept_o,
    output biu_line_t                    rd_accept_line_o
);

  logic        [NumClients-1:0] gnt;
  logic        [NumClients-1:0] ar_wait;  // a write of the client's line is in flight
  logic        [NumClients-1:0] ar_req;
  logic                         accept;
  logic                         id_ok;
  axi_id_t                      alloc_id;
  biu_req_t                     req_sel;
  client_t                      req_client;
  client_t                      r_client;
  tag_t                         r_tag;
  logic                         r_pop;
  logic                         r_busy;
  logic                         r_last_by_len;
  logic                         r_known;
  logic                         r_last_bad;
  logic        [NumClients-1:0] r_valid_q;
  logic        [NumClients-1:0] r_valid_d;
  biu_r_beat_t                  r_beat_q;
  biu_r_beat_t                  r_beat_d;

  // Read-after-write ordering against the registered write table
  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      biu_line_t line;
      line = ar_req_i[c].addr[BiuLineLsb+:BiuLineWidth];
      ar_wait[c] = line_in_flight(wr_busy_i, wr_line_i, line);
    end
  end

  assign ar_req = ar_valid_i & ~ar_wait;

  // AR arbitration and ID allocation
  wh_rr_arb #(
      .N(NumClients)
  ) i_ar_arb (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .req_i    (ar_req),
      .gnt_o    (gnt),
      .advance_i(accept)
  );

  wh_onehot_mux #(
      .T(biu_req_t),
      .N(NumClients)
  ) i_ar_mux (
      .sel_i (gnt),
      .data_i(ar_req_i),
      .data_o(req_sel)
  );

  assign req_client      = client_of_grant(gnt);

  assign accept          = (|gnt) && id_ok && ar_push_ready_i;
  assign ar_ready_o      = accept ? gnt : '0;
  assign ar_push_valid_o = (|gnt) && id_ok;
  assign ar_push_data_o  = biu_ax_from_req(req_sel, alloc_id);

  wh_biu_id_table i_ids (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .alloc_i        (accept),
      .alloc_client_i (req_client),
      .alloc_tag_i    (req_sel.tag),
      .alloc_len_i    (req_sel.len),
      .alloc_line_i   (req_sel.addr[BiuLineLsb+:BiuLineWidth]),
      .alloc_ok_o     (id_ok),
      .alloc_id_o     (alloc_id),
      .lookup_id_i    (r_pop_data_i.id),
      .lookup_client_o(r_client),
      .lookup_tag_o   (r_tag),
      .lookup_busy_o  (r_busy),
      .lookup_last_o  (r_last_by_len),
      .beat_i         (r_pop && r_known),
      .release_i      (r_pop && r_known && (r_last_by_len || r_pop_data_i.last)),
      .release_id_i   (r_pop_data_i.id),
      .busy_o         (rd_busy_o),
      .line_o         (rd_line_o)
  );

  assign rd_accept_o      = accept;
  assign rd_accept_line_o = req_sel.addr[BiuLineLsb+:BiuLineWidth];

  // R routing. A beat whose ID is not in flight is a slave protocol error: it is dropped,
  // never delivered to the client a stale table entry names. The table's busy bit is set
  // before the AR reaches AXI, so a beat that came before that AR's handshake is known by its
  // stale flag (set on the AXI side). The burst length decides the last beat; an RLAST that
  // disagrees ends the burst with an error.
  assign r_pop_ready_o    = 1'b1;
  assign r_pop            = r_pop_valid_i;
  assign r_known          = r_busy && !r_pop_data_i.stale;
  assign r_last_bad       = r_known && (r_pop_data_i.last != r_last_by_len);
  assign proto_err_o      = r_pop && (!r_known || r_last_bad);
  assign proto_id_o       = r_pop_data_i.id;

  always_comb begin
    r_valid_d = '0;
    if (r_pop && r_known) begin
      r_valid_d[r_client] = 1'b1;
    end
    r_beat_d.data = r_pop_data_i.data;
    r_beat_d.last = r_last_by_len || r_pop_data_i.last;
    r_beat_d.err  = axi_resp_is_error(r_pop_data_i.resp) || r_last_bad;
    r_beat_d.tag  = r_tag;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      r_valid_q <= '0;
    end else begin
      r_valid_q <= r_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_pop) begin
      r_beat_q <= r_beat_d;
    end
  end

  assign r_valid_o   = r_valid_q;
  assign r_beat_o    = r_beat_q;
  assign read_beat_o = |r_valid_q;

endmodule
