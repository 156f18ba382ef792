// Carry-save reduction tree: reduces Rows addends of Width bits to a sum row and a carry row
// whose sum equals the sum of the addends modulo 2^Width.
// Latency: combinational. Each level groups the rows in threes into full-adder rows (3:2
// compressors) and passes the remainder through, so the depth is about log1.5(Rows / 2)
// full-adder delays; the final carry-propagate add is left to the caller.
module wh_csa_tree #(
    parameter int unsigned Rows  = 3,
    parameter int unsigned Width = 64
) (
    input  logic [ Rows-1:0][Width-1:0] rows_i,
    output logic [Width-1:0]            sum_o,
    output logic [Width-1:0]            carry_o
);

  // Rows left after `level` levels of 3:2 compression.
  function automatic int unsigned rows_after(int unsigned level);
    int unsigned n;
    n = Rows;
    for (int unsigned l = 0; l < level; l++) begin
      n = n - n / 3;
    end
    return n;
  endfunction

  // Levels needed to reach two rows.
  function automatic int unsigned num_levels();
    int unsigned n;
    int unsigned l;
    n = Rows;
    l = 0;
    while (n > 2) begin
      n = n - n / 3;
      l++;
    end
    return l;
  endfunction

  localparam int unsigned Levels = num_levels();

  if (Rows < 2) begin : gen_param_check
    $error("wh_csa_tree: Rows must be at least 2");
  end

  // level_rows[l] holds the rows entering level l; level_rows[Levels] the final two.
  for (genvar l = 0; l <= Levels; l++) begin : gen_level
    localparam int unsigned NumIn = rows_after(l);
    logic [NumIn-1:0][Width-1:0] in_rows;

    if (l == 0) begin : gen_input
      assign in_rows = rows_i;
    end else begin : gen_compress
      localparam int unsigned NumPrev = rows_after(l - 1);
      localparam int unsigned NumGroups = NumPrev / 3;
      for (genvar g = 0; g < NumGroups; g++) begin : gen_group
        logic [Width-1:0] x;
        logic [Width-1:0] y;
        logic [Width-1:0] z;
        assign x = gen_level[l-1].in_rows[3*g];
        assign y = gen_level[l-1].in_rows[3*g+1];
        assign z = gen_level[l-1].in_rows[3*g+2];
        assign in_rows[2*g] = x ^ y ^ z;
        assign in_rows[2*g+1] = {
          ((x[Width-2:0] & y[Width-2:0]) | (x[Width-2:0] & z[Width-2:0]) |
                                  (y[Width-2:0] & z[Width-2:0])),
          1'b0
        };
      end
      for (genvar p = 3 * NumGroups; p < NumPrev; p++) begin : gen_pass
        assign in_rows[p-NumGroups] = gen_level[l-1].in_rows[p];
      end
    end
  end

  assign sum_o   = gen_level[Levels].in_rows[0];
  assign carry_o = gen_level[Levels].in_rows[1];

endmodule
