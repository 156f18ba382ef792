// Decode input hold: the instructions fetch delivered that have not yet left decode, in program
// order, each with the MOP pointer fetch gave it. The D1 group is the first Slots of the held slots
// followed by the fetch group being taken (visible stream); the slots of that stream that do
// not leave in the cycle's group (beyond the group, or from a cut head on) are held.
// Latency: the held slots are registered; the group of a cycle is a select of held and fetch
// slots by the registered count (no logic on the count in that cycle). Handshake: full_o is
// high when Slots or more slots are held, and then no fetch group may be taken, so the held
// count stays within 2*Slots-2 (at most Slots-1 held plus a group of Slots, less one leaving).
// fire_i: the group leaves D1 (written into the output register); cut_i: one-hot slot of the
// group from which the slots stay (zero: the whole group leaves); drop_i: a decode redirect
// leaves with the group and every younger slot is dropped; clear_i: a kill drops everything.
module wh_decode_hold
  import wh_cfg_pkg::*;
  import wh_pkg::*;
#(
    parameter int unsigned Slots = DecodeWidth
) (
    input  logic                    clk_i,
    input  logic                    rst_i,
    input  logic                    clear_i,
    // Fetch group of this cycle
    input  logic        [Slots-1:0] fetch_valid_i,
    input  fetch_slot_t [Slots-1:0] fetch_slot_i,
    input  logic                    fetch_take_i,
    // Group of this cycle, to decode
    output logic        [Slots-1:0] grp_valid_o,
    output fetch_slot_t [Slots-1:0] grp_slot_o,
    // Outcome of the group
    input  logic                    fire_i,
    input  logic        [Slots-1:0] cut_i,
    input  logic                    drop_i,
    output logic                    full_o
);

  localparam int unsigned HoldSlots = 2 * Slots - 2;
  localparam int unsigned VisSlots = 2 * Slots - 1;
  localparam int unsigned CntWidth = $clog2(VisSlots + 1);

  if (Slots < 2) begin : gen_param_check
    $error("wh_decode_hold: Slots must be at least 2");
  end

  typedef logic [CntWidth-1:0] cnt_t;

  fetch_slot_t [HoldSlots-1:0] hold_slot_q;
  cnt_t                        hold_cnt_q;
  cnt_t                        hold_cnt_d;

  // Visible stream: held slots, then the fetch group being taken.
  logic        [ VisSlots-1:0] vis_valid;
  fetch_slot_t [ VisSlots-1:0] vis_slot;
  cnt_t                        fetch_cnt;
  cnt_t                        vis_cnt;

  always_comb begin
    fetch_cnt = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      fetch_cnt = fetch_cnt + cnt_t'(fetch_valid_i[s] && fetch_take_i);
    end
    vis_cnt = hold_cnt_q + fetch_cnt;
  end

  always_comb begin
    for (int unsigned j = 0; j < VisSlots; j++) begin
      vis_valid[j] = 1'b0;
      vis_slot[j]  = fetch_slot_i[0];
      if (j < HoldSlots && cnt_t'(j) < hold_cnt_q) begin
        vis_valid[j] = 1'b1;
        vis_slot[j]  = hold_slot_q[j];
      end else begin
        for (int unsigned f = 0; f < Slots; f++) begin
          if (cnt_t'(j) == hold_cnt_q + cnt_t'(f)) begin
            vis_valid[j] = fetch_valid_i[f] && fetch_take_i;
            vis_slot[j]  = fetch_slot_i[f];
          end
        end
      end
    end
  end

  // Beyond the group, the held count stands for the valid bits.
  logic unused_vis_valid;
  assign unused_vis_valid = ^vis_valid[VisSlots-1:Slots];

  assign grp_valid_o      = vis_valid[Slots-1:0];
  assign grp_slot_o       = vis_slot[Slots-1:0];
  assign full_o           = hold_cnt_q >= cnt_t'(Slots);

  // Slots that stay: from the cut slot on, else from the end of the group.
  cnt_t leave_cnt;

  always_comb begin
    leave_cnt = cnt_t'(Slots);
    for (int unsigned s = 0; s < Slots; s++) begin
      if (cut_i[s]) begin
        leave_cnt = cnt_t'(s);
      end
    end
  end

  always_comb begin
    hold_cnt_d = hold_cnt_q;
    if (fire_i) begin
      if (drop_i || vis_cnt <= leave_cnt) begin
        hold_cnt_d = '0;
      end else begin
        hold_cnt_d = vis_cnt - leave_cnt;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || clear_i) begin
      hold_cnt_q <= '0;
    end else begin
      hold_cnt_q <= hold_cnt_d;
    end
  end

  // Held data: the visible stream shifted by the slots that leave. The shift select comes
  // from the cut, late in D1; the data inputs are early (registers and fetch slots).
  fetch_slot_t [HoldSlots-1:0] hold_slot_d;

  always_comb begin
    for (int unsigned i = 0; i < HoldSlots; i++) begin
      hold_slot_d[i] = vis_slot[VisSlots-1];
      for (int unsigned c = 1; c <= Slots; c++) begin
        if (c + i < VisSlots && leave_cnt == cnt_t'(c)) begin
          hold_slot_d[i] = vis_slot[c+i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      hold_slot_q <= hold_slot_d;
    end
  end

endmodule
