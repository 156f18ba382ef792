// Synchronous two-port RAM wrapper: one read port and one write port (1R1W).
// Latency: read data appears in the cycle after re_i and holds until the next read. A read and
// a write of the same address in one cycle return the old contents. No reset: contents are
// undefined until written; users keep their own valid bits in flops.
// Technology: behavioural model; the ASAP7 mapping (rtl/common/asap7/) replaces it in
// synthesis, placing arrays over 4,096 bits in fakeregfile or fakeram macros.
module wh_ram_2p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    // Read port
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    // Write port
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

endmodule
