// Leading-zero counter: the number of zero bits above the most significant set bit of
// data_i, and zero_o when no bit is set (count_o is then Width - 1).
// Latency: combinational, a binary tree of log2(Width) levels: each node takes its upper
// half's count when the upper half has a set bit, otherwise its lower half's count with the
// level's bit set.
module wh_lzc #(
    parameter  int unsigned Width      = 64,
    localparam int unsigned CountWidth = $clog2(Width)
) (
    input  logic [     Width-1:0] data_i,
    output logic [CountWidth-1:0] count_o,
    output logic                  zero_o
);

  if (Width < 2 || (Width & (Width - 1)) != 0) begin : gen_param_check
    $error("wh_lzc: Width must be a power of two of at least 2");
  end

  // Level l (1..CountWidth) has Width >> l nodes with l-bit counts; node 0 is the least
  // significant part of data_i.
  for (genvar l = 1; l <= CountWidth; l++) begin : gen_level
    localparam int unsigned Nodes = Width >> l;
    logic [Nodes-1:0]        any;
    logic [Nodes-1:0][l-1:0] count;

    for (genvar n = 0; n < Nodes; n++) begin : gen_node
      if (l == 1) begin : gen_leaf
        assign any[n]   = data_i[2*n+1] || data_i[2*n];
        assign count[n] = !data_i[2*n+1];
      end else begin : gen_inner
        logic upper_any;
        assign upper_any = gen_level[l-1].any[2*n+1];
        assign any[n] = upper_any || gen_level[l-1].any[2*n];
        assign count[n]  = upper_any ? {1'b0, gen_level[l-1].count[2*n+1]} :
                                       {1'b1, gen_level[l-1].count[2*n]};
      end
    end
  end

  assign count_o = gen_level[CountWidth].count[0];
  assign zero_o  = !gen_level[CountWidth].any[0];

endmodule
