// BIU write path, core clock domain: AW arbitration and ID allocation, W ordering, B routing.
// Latency: a client's AW is accepted combinationally (aw_ready_o) and enters the AW FIFO at
// the next edge; W beats are forwarded combinationally (w_ready_o) into the W FIFO; a B
// popped in cycle T is presented to its client from registers in T+1.
// Handshakes: AW valid/ready per client, accepted when the arbiter grants it, an ID is free,
// the AW FIFO and the order FIFO have room. W valid/ready: only the client at the head of the
// order FIFO (the oldest AW whose beats are not all taken) is served, until its w_last beat.
// B is popped whenever present, routed by the ID table, and frees the ID. A B marked stale
// (its ID not in flight on AXI) or whose ID is not in flight in the table is a protocol
// error: dropped (never delivered to the client the table names) and reported on
// proto_err_o with its ID.
// Ordering: a client's AW is not arbitrated while a read of its line is in flight (rd_busy_i,
// until its last beat is popped) or is accepted in this cycle (rd_accept_i), so the read
// reaches the slave first; the read path holds reads of a line with a write in flight.
module wh_biu_write
  import wh_biu_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_i,
    // Client AW requests
    input  logic        [NumClients-1:0] aw_valid_i,
    input  biu_req_t                     aw_req_i        [NumClients],
    output logic        [NumClients-1:0] aw_ready_o,
    // Client W beats
    input  logic        [NumClients-1:0] w_valid_i,
    input  biu_w_t                       w_beat_i        [NumClients],
    output logic        [NumClients-1:0] w_ready_o,
    // AW FIFO push side
    output logic                         aw_push_valid_o,
    input  logic                         aw_push_ready_i,
    output biu_ax_t                      aw_push_data_o,
    // W FIFO push side
    output logic                         w_push_valid_o,
    input  logic                         w_push_ready_i,
    output biu_w_t                       w_push_data_o,
    // B FIFO pop side
    input  logic                         b_pop_valid_i,
    output logic                         b_pop_ready_o,
    input  biu_b_t                       b_pop_data_i,
    // B responses to the clients (the response is shared, the valid is per client)
    output logic        [NumClients-1:0] b_valid_o,
    output biu_b_resp_t                  b_resp_o,
    // Performance event: a W beat taken this cycle
    output logic                         write_beat_o,
    // Protocol error (one-cycle pulse) and the ID of the response
    output logic                         proto_err_o,
    output axi_id_t                      proto_id_o,
    // Read-after-write ordering: reads in flight and accepted in, writes in flight out
    input  logic        [ NumAxiIds-1:0] rd_busy_i,
    input  biu_line_t                    rd_line_i       [ NumAxiIds],
    input  logic                         rd_accept_i,
    input  biu_line_t                    rd_accept_line_i,
    output logic        [ NumAxiIds-1:0] wr_busy_o,
    output biu_line_t                    wr_line_o       [ NumAxiIds]
);

  localparam int unsigned OrderDepth = 4;

  logic        [NumClients-1:0] gnt;
  logic        [NumClients-1:0] aw_wait;  // a read of the client's line is in flight
  logic        [NumClients-1:0] aw_req;
  logic                         accept;
  logic                         id_ok;
  axi_id_t                      alloc_id;
  biu_req_t                     req_sel;
  client_t                      req_client;
  logic                         order_push_ready;
  logic                         order_valid;
  client_t                      order_client;
  logic        [NumClients-1:0] w_owner;
  logic        [           2:0] unused_order_count;  // occupancy, not needed
  logic                         w_take;
  client_t                      b_client;
  tag_t                         b_tag;
  logic                         b_busy;
  logic                         b_known;
  logic                         unused_b_last;
  logic        [NumClients-1:0] b_valid_q;
  logic        [NumClients-1:0] b_valid_d;
  biu_b_resp_t                  b_resp_q;

  // Ordering against the reads in flight and the read accepted in this cycle
  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      biu_line_t line;
      line = aw_req_i[c].addr[BiuLineLsb+:BiuLineWidth];
      aw_wait[c] = (rd_accept_i && (rd_accept_line_i == line)) ||
          line_in_flight(rd_busy_i, rd_line_i, line);
    end
  end

  assign aw_req = aw_valid_i & ~aw_wait;

  // AW arbitration and ID allocation
  wh_rr_arb #(
      .N(NumClients)
  ) i_aw_arb (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .req_i    (aw_req),
      .gnt_o    (gnt),
      .advance_i(accept)
  );

  wh_onehot_mux #(
      .T(biu_req_t),
      .N(NumClients)
  ) i_aw_mux (
      .sel_i (gnt),
      .data_i(aw_req_i),
      .data_o(req_sel)
  );

  assign req_client      = client_of_grant(gnt);

  assign accept          = (|gnt) && id_ok && aw_push_ready_i && order_push_ready;
  assign aw_ready_o      = accept ? gnt : '0;
  assign aw_push_valid_o = (|gnt) && id_ok && order_push_ready;
  assign aw_push_data_o  = biu_ax_from_req(req_sel, alloc_id);

  wh_biu_id_table i_ids (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .alloc_i        (accept),
      .alloc_client_i (req_client),
      .alloc_tag_i    (req_sel.tag),
      .alloc_len_i    (8'd0),
      .alloc_line_i   (req_sel.addr[BiuLineLsb+:BiuLineWidth]),
      .alloc_ok_o     (id_ok),
      .alloc_id_o     (alloc_id),
      .lookup_id_i    (b_pop_data_i.id),
      .lookup_client_o(b_client),
      .lookup_tag_o   (b_tag),
      .lookup_busy_o  (b_busy),
      .lookup_last_o  (unused_b_last),
      .beat_i         (1'b0),
      .release_i      (b_pop_valid_i && b_known),
      .release_id_i   (b_pop_data_i.id),
      .busy_o         (wr_busy_o),
      .line_o         (wr_line_o)
  );

  // W ordering: the order FIFO holds the client of every accepted AW whose beats are not all
  // taken, oldest first. It is pushed in the cycle of the AW handshake and popped with the
  // w_last beat, so AXI sees the W beats in AW order.
  wh_fifo #(
      .T    (client_t),
      .Depth(OrderDepth)
  ) i_order (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .flush_i     (1'b0),
      .push_valid_i(accept),
      .push_ready_o(order_push_ready),
      .push_data_i (req_client),
      .pop_valid_o (order_valid),
      .pop_ready_i (w_take && w_push_data_o.last),
      .pop_data_o  (order_client),
      .count_o     (unused_order_count)
  );

  always_comb begin
    w_owner = '0;
    if (order_valid) begin
      w_owner[order_client] = 1'b1;
    end
  end

  assign w_push_valid_o = |(w_owner & w_valid_i);
  assign w_push_data_o  = w_beat_i[order_client];
  assign w_take         = w_push_valid_o && w_push_ready_i;
  assign w_ready_o      = w_push_ready_i ? w_owner : '0;
  assign write_beat_o   = w_take;

  // B routing. The table's busy bit is set before the AW reaches AXI: a B that came before
  // that AW's handshake is known by its stale flag (set on the AXI side).
  assign b_pop_ready_o  = 1'b1;
  assign b_known        = b_busy && !b_pop_data_i.stale;

  always_comb begin
    b_valid_d = '0;
    if (b_pop_valid_i && b_known) begin
      b_valid_d[b_client] = 1'b1;
    end
  end

  assign proto_err_o = b_pop_valid_i && !b_known;
  assign proto_id_o  = b_pop_data_i.id;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      b_valid_q <= '0;
    end else begin
      b_valid_q <= b_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_pop_valid_i) begin
      b_resp_q.err <= axi_resp_is_error(b_pop_data_i.resp);
      b_resp_q.tag <= b_tag;
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_resp_o  = b_resp_q;

endmodule
