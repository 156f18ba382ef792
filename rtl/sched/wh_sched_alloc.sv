// Issue-queue entry allocation: picks the entries that the DecodeWidth dispatch slots write.
// Latency: combinational from the registered valid bits (no path from this cycle's select).
// Handshakes: ready_o is high when at least DecodeWidth entries are free; then slot w's
// alloc_o[w] is one-hot and the slots' entries are distinct. Even slots take the first and
// second free entries from the low end of the index range, odd slots from the high end, so the
// four finders work in parallel. An entry freed at select or by a kill in this cycle is free
// for dispatch in the next cycle.
module wh_sched_alloc
  import wh_cfg_pkg::*;
  import wh_sched_pkg::*;
(
    input  iq_vec_t                   valid_i,  // entry valid bits (registered)
    output iq_vec_t [DecodeWidth-1:0] alloc_o,  // per dispatch slot: the entry it writes
    output logic                      ready_o   // DecodeWidth entries are free
);

  // Fixed orders for the finders: low_first[i][j] marks j below i, high_first[i][j] marks j
  // above i, so oldest() returns the lowest or the highest free entry.
  iq_mat_t low_first;
  iq_mat_t high_first;
  iq_vec_t free_vec;
  iq_vec_t low0;
  iq_vec_t high0;

  if (DecodeWidth != 2 && DecodeWidth != 4) begin : gen_width_check
    $error("wh_sched_alloc: DecodeWidth must be 2 or 4");
  end
  if (IqEntries < 2 * DecodeWidth) begin : gen_size_check
    $error("wh_sched_alloc: IqEntries must be at least twice DecodeWidth");
  end

  for (genvar i = 0; i < IqEntries; i++) begin : gen_order
    for (genvar j = 0; j < IqEntries; j++) begin : gen_col
      assign low_first[i][j]  = (j < i);
      assign high_first[i][j] = (j > i);
    end
  end

  assign free_vec   = ~valid_i;
  assign low0       = oldest(free_vec, low_first);
  assign high0      = oldest(free_vec, high_first);
  assign alloc_o[0] = low0;
  assign alloc_o[1] = high0;

  // Enough free entries, without a population count: with two finders, at least two entries
  // are free when the lowest exists and is not the highest; with four, at least four are free
  // when the second lowest exists and is neither the highest nor the second highest.
  if (DecodeWidth == 4) begin : gen_four
    iq_vec_t low1;
    iq_vec_t high1;
    assign low1       = second_oldest(free_vec, low_first);
    assign high1      = second_oldest(free_vec, high_first);
    assign alloc_o[2] = low1;
    assign alloc_o[3] = high1;
    assign ready_o    = (|low1) & ~|(low1 & (high0 | high1));
  end else begin : gen_two
    assign ready_o = (|low0) & ~|(low0 & high0);
  end

endmodule
