// Synchronous single-port RAM wrapper: one read or write per cycle.
// Latency: read data appears in the cycle after a request with en_i high and we_i low, and
// holds until the next read. A write returns nothing on rdata_o. No reset: contents and
// rdata_o are undefined until written; users keep their own valid bits in flops.
// Technology: this file is the behavioural model. The synthesis file list replaces it with
// the ASAP7 mapping (rtl/common/asap7/), which places arrays over 4,096 bits in fakeram macros.
module wh_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end
  end

endmodule
