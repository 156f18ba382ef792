// Drives one ASAP7 wh_ram_1p and one ASAP7 wh_ram_2p of the same shape with random reads and
// writes and checks them against an array model of the wrapper specification: read data one
// cycle after the read, held until the next read; a 1R1W read of the word written in the same
// cycle returns the old contents.
module tb_ram_asap7_harness #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64
) (
    input  logic clk_i,
    output int   errors_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  logic                 en1;
  logic                 we1;
  logic [AddrWidth-1:0] addr1;
  logic [    Width-1:0] wdata1;
  logic [    Width-1:0] rdata1;
  logic                 re2;
  logic [AddrWidth-1:0] raddr2;
  logic [    Width-1:0] rdata2;
  logic                 we2;
  logic [AddrWidth-1:0] waddr2;
  logic [    Width-1:0] wdata2;
  logic [    Width-1:0] model1  [Depth];
  logic [    Width-1:0] model2  [Depth];
  logic [    Width-1:0] expect1;
  logic [    Width-1:0] expect2;
  logic                 valid1;
  logic                 valid2;
  int                   errors;

  wh_ram_1p #(
      .Width(Width),
      .Depth(Depth)
  ) dut_1p (
      .clk_i  (clk_i),
      .en_i   (en1),
      .we_i   (we1),
      .addr_i (addr1),
      .wdata_i(wdata1),
      .rdata_o(rdata1)
  );

  wh_ram_2p #(
      .Width(Width),
      .Depth(Depth)
  ) dut_2p (
      .clk_i  (clk_i),
      .re_i   (re2),
      .raddr_i(raddr2),
      .rdata_o(rdata2),
      .we_i   (we2),
      .waddr_i(waddr2),
      .wdata_i(wdata2)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width+31:0] w;
    for (int unsigned i = 0; i < Width; i += 32) w[i+:32] = $urandom();
    return w[Width-1:0];
  endfunction

  initial begin
    errors = 0;
    valid1 = 1'b0;
    valid2 = 1'b0;
    // The model starts from known contents: write every word first.
    en1    = 1'b0;
    re2    = 1'b0;
    we2    = 1'b0;
    for (int unsigned a = 0; a < Depth; a++) begin
      @(negedge clk_i);
      en1    = 1'b1;
      we1    = 1'b1;
      addr1  = AddrWidth'(a);
      wdata1 = random_word();
      we2    = 1'b1;
      waddr2 = AddrWidth'(a);
      wdata2 = random_word();
      model1[a] = wdata1;
      model2[a] = wdata2;
    end
    forever begin
      @(negedge clk_i);
      en1    = ($urandom_range(99) < 70);
      we1    = ($urandom_range(99) < 40);
      addr1  = AddrWidth'($urandom_range(Depth - 1));
      wdata1 = random_word();
      re2    = ($urandom_range(99) < 60);
      raddr2 = AddrWidth'($urandom_range(Depth - 1));
      we2    = ($urandom_range(99) < 50);
      waddr2 = ($urandom_range(99) < 20) ? raddr2 : AddrWidth'($urandom_range(Depth - 1));
      wdata2 = random_word();
    end
  end

  always @(posedge clk_i) begin
    if (valid1 && rdata1 !== expect1) begin
      $display("tb_ram_asap7 %0dx%0d 1p: read %h expected %h", Depth, Width, rdata1, expect1);
      errors++;
    end
    if (valid2 && rdata2 !== expect2) begin
      $display("tb_ram_asap7 %0dx%0d 2p: read %h expected %h", Depth, Width, rdata2, expect2);
      errors++;
    end
    if (en1 && !we1) begin
      expect1 <= model1[addr1];
      valid1  <= 1'b1;
    end
    if (en1 && we1) model1[addr1] = wdata1;
    if (re2) begin
      expect2 <= model2[raddr2];
      valid2  <= 1'b1;
    end
    if (we2) model2[waddr2] = wdata2;
  end

  assign errors_o = errors;

endmodule
