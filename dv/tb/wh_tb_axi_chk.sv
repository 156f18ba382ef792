// AXI4 protocol checker of the bench, at the core's master port (AMBA AXI4 specification,
// "Handshake process" and "Channel signaling requirements"). Written from the AXI4
// specification, not from the design. On AR, AW and W the master raises VALID and holds it,
// and every payload field stable, until the cycle of READY; on R and B the bench's slave
// obeys the same rule. No VALID is unknown outside reset. Checked at each rising edge of the
// system clock; off while the fabric's reset (the system reset or the core's ndmreset_o) is
// high and for ResetTailCycles after it, while the core's AXI-side half leaves its reset
// through its synchronizers (a reset may withdraw a VALID: the specification allows it).
module wh_tb_axi_chk #(
    parameter int unsigned ResetTailCycles = 4,
    parameter bit          NonSecure       = 1'b0  // expected AxPROT[1] (the core's AxiNonSecure)
) (
    wh_tb_axi_if axi  // bench side of the AXI port, observed only
);

  if (ResetTailCycles == 0) begin : gen_param_check
    $error("wh_tb_axi_chk: ResetTailCycles must be at least 1");
  end

  localparam int unsigned TailWidth = $clog2(ResetTailCycles + 1);
  logic [TailWidth-1:0] tail_q;
  logic                 quiet;

  // The fabric's reset, stretched.
  always_ff @(posedge axi.clk) begin
    if (axi.rst !== 1'b0) tail_q <= TailWidth'(ResetTailCycles);
    else if (tail_q != '0) tail_q <= tail_q - 1'b1;
  end
  assign quiet = (axi.rst !== 1'b0) || (tail_q != '0);

  // Payload of each channel, as one vector per channel.
  logic [$bits(axi.ar_addr)+23:0] ar_payload;
  logic [$bits(axi.aw_addr)+23:0] aw_payload;
  logic [ $bits(axi.w_data)+16:0] w_payload;
  logic [  $bits(axi.r_data)+5:0] r_payload;
  logic [                    4:0] b_payload;
  assign ar_payload = {
    axi.ar_id,
    axi.ar_addr,
    axi.ar_len,
    axi.ar_size,
    axi.ar_burst,
    axi.ar_lock,
    axi.ar_cache,
    axi.ar_prot
  };
  assign aw_payload = {
    axi.aw_id,
    axi.aw_addr,
    axi.aw_len,
    axi.aw_size,
    axi.aw_burst,
    axi.aw_lock,
    axi.aw_cache,
    axi.aw_prot
  };
  assign w_payload = {axi.w_data, axi.w_strb, axi.w_last};
  assign r_payload = {axi.r_id, axi.r_data, axi.r_resp, axi.r_last};
  assign b_payload = {axi.b_id, axi.b_resp};

  // Read address channel
  AxiArValidHeld_A :
  assert property (@(posedge axi.clk) disable iff (quiet)
    (axi.ar_valid && !axi.ar_ready) |=> axi.ar_valid)
  else $error("AXI: ARVALID withdrawn before ARREADY");
  AxiArPayloadStable_A :
  assert property (@(posedge axi.clk) disable iff (quiet)
    (axi.ar_valid && !axi.ar_ready) |=> $stable(
      ar_payload
  ))
  else $error("AXI: an AR field changed while ARVALID waited for ARREADY");

  // Write address channel
  AxiAwValidHeld_A :
  assert property (@(posedge axi.clk) disable iff (quiet)
    (axi.aw_valid && !axi.aw_ready) |=> axi.aw_valid)
  else $error("AXI: AWVALID withdrawn before AWREADY");
  AxiAwPayloadStable_A :
  assert property (@(posedge axi.clk) disable iff (quiet)
    (axi.aw_valid && !axi.aw_ready) |=> $stable(
      aw_payload
  ))
  else $error("AXI: an AW field changed while AWVALID waited for AWREADY");

  // Write data channel
  AxiWValidHeld_A :
  assert property (@(posedge axi.clk) disable iff (quiet)
    (axi.w_valid && !axi.w_ready) |=> axi.w_valid)
  else $error("AXI: WVALID withdrawn before WREADY");
  AxiWPayloadStable_A :
  assert property (@(posedge axi.clk) disable iff (quiet) (axi.w_valid && !axi.w_ready) |=> $stable(
      w_payload
  ))
  else $error("AXI: WDATA, WSTRB or WLAST changed while WVALID waited for WREADY");

  // Responses of the bench's slave
  AxiRHeld_A :
  assert property (@(posedge axi.clk) disable iff (quiet)
    (axi.r_valid && !axi.r_ready) |=> axi.r_valid && $stable(
      r_payload
  ))
  else $error("AXI: the bench's R beat changed or withdrawn before RREADY");
  AxiBHeld_A :
  assert property (@(posedge axi.clk) disable iff (quiet)
    (axi.b_valid && !axi.b_ready) |=> axi.b_valid && $stable(
      b_payload
  ))
  else $error("AXI: the bench's B response changed or withdrawn before BREADY");

  // Known handshake signals
  AxiHandshakeKnown_A :
  assert property (@(posedge axi.clk) disable iff (quiet) !$isunknown(
      {axi.ar_valid, axi.aw_valid, axi.w_valid, axi.r_ready, axi.b_ready}
  ))
  else $error("AXI: a master VALID or READY is unknown outside reset");

  // Protection: AxPROT[1] (non-secure) of every AR and AW is the core's AxiNonSecure
  // (integration guide, "Parameters").
  AxiArProtNonSecure_A :
  assert property (@(posedge axi.clk) disable iff (quiet)
    (axi.ar_valid && axi.ar_ready) |-> axi.ar_prot[1] == NonSecure)
  else $error("AXI: ARPROT[1] is %0b, expected %0b (AxiNonSecure)", axi.ar_prot[1], NonSecure);
  AxiAwProtNonSecure_A :
  assert property (@(posedge axi.clk) disable iff (quiet)
    (axi.aw_valid && axi.aw_ready) |-> axi.aw_prot[1] == NonSecure)
  else $error("AXI: AWPROT[1] is %0b, expected %0b (AxiNonSecure)", axi.aw_prot[1], NonSecure);

endmodule
