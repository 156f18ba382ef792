// JTAG TAP controller of the debug transport module (IEEE 1149.1 state machine) with the
// 5-bit instruction register, in the tck domain.
// State: advances on each rising edge of tck_i by tms_i; rst_i (trst_n synchronized to tck,
// never the core's reset) holds Test-Logic-Reset. Test-Logic-Reset loads IDCODE into the IR.
// Strobes: capture_dr_o, shift_dr_o, update_dr_o are high in the Capture-DR, Shift-DR and
// Update-DR states; the data register acts on the rising edge that leaves the state.
// Capture-IR loads 5'b00001 (the two low bits fixed by IEEE 1149.1).
// tdo: tdo_o and tdo_oe_o are registers that change on the falling edge of tck_i: the IR's
// or the selected data register's low bit in Shift-IR or Shift-DR, driven (tdo_oe_o) only in
// those states, else 0. trst_ni clears both at once, without tck.
// Latency: none beyond the TAP protocol.
module wh_dtm_tap
  import wh_dbg_pkg::*;
(
    input  logic                   tck_i,
    input  logic                   rst_i,
    input  logic                   trst_ni,       // asynchronous clear of tdo_o, tdo_oe_o
    input  logic                   tms_i,
    input  logic                   tdi_i,
    // Data register interface
    output logic [JtagIrWidth-1:0] ir_o,
    output logic                   capture_dr_o,
    output logic                   shift_dr_o,
    output logic                   update_dr_o,
    input  logic                   dr_tdo_i,      // low bit of the selected data register
    // Serial output
    output logic                   tdo_o,
    output logic                   tdo_oe_o
);

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR_SCAN,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR_SCAN,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  localparam logic [JtagIrWidth-1:0] IrCaptureValue = 5'b00001;

  tap_state_e                   state_q;
  tap_state_e                   state_d;
  logic       [JtagIrWidth-1:0] ir_q;
  logic       [JtagIrWidth-1:0] ir_sr_q;
  logic                         tdo_d;
  logic                         tdo_oe_d;
  logic                         tdo_q;
  logic                         tdo_oe_q;

  always_comb begin
    unique case (state_q)
      TEST_LOGIC_RESET: state_d = tms_i ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_d = tms_i ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   state_d = tms_i ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_d = tms_i ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_d = tms_i ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_d = tms_i ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_d = tms_i ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   state_d = tms_i ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_d = tms_i ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_d = tms_i ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_d = tms_i ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_d = tms_i ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      default:          state_d = TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck_i) begin
    if (rst_i) begin
      state_q <= TEST_LOGIC_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  // Instruction register: shift register and the instruction it updates
  always_ff @(posedge tck_i) begin
    if (rst_i || (state_q == TEST_LOGIC_RESET)) begin
      ir_q <= IrIdcode;
    end else if (state_q == UPDATE_IR) begin
      ir_q <= ir_sr_q;
    end
  end

  always_ff @(posedge tck_i) begin
    if (state_q == CAPTURE_IR) begin
      ir_sr_q <= IrCaptureValue;
    end else if (state_q == SHIFT_IR) begin
      ir_sr_q <= {tdi_i, ir_sr_q[JtagIrWidth-1:1]};
    end
  end

  assign ir_o         = ir_q;
  assign capture_dr_o = (state_q == CAPTURE_DR);
  assign shift_dr_o   = (state_q == SHIFT_DR);
  assign update_dr_o  = (state_q == UPDATE_DR);

  // tdo and its enable: the shifted bit in Shift-IR and Shift-DR, else 0 (also while rst_i).
  always_comb begin
    tdo_oe_d = 1'b0;
    tdo_d    = 1'b0;
    if (!rst_i && (state_q == SHIFT_IR)) begin
      tdo_oe_d = 1'b1;
      tdo_d    = ir_sr_q[0];
    end else if (!rst_i && (state_q == SHIFT_DR)) begin
      tdo_oe_d = 1'b1;
      tdo_d    = dr_tdo_i;
    end
  end

  // Launched on the falling edge, so tdo is stable at the debugger's next rising edge. TRST
  // clears the register asynchronously, as IEEE 1149.1 has TRST* reset the TAP: the pad
  // enable is 0 from TRST on, also while tck is stopped. The clear's release is safe at any
  // time: rst_i, set with TRST and released on the second rising edge after it, holds both
  // inputs at 0, so no falling edge near the release can change the register.
  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_oe_q <= 1'b0;
      tdo_q    <= 1'b0;
    end else begin
      tdo_oe_q <= tdo_oe_d;
      tdo_q    <= tdo_d;
    end
  end

  assign tdo_o    = tdo_q;
  assign tdo_oe_o = tdo_oe_q;

endmodule
