// AXI traffic of the stub core: reads 64-byte lines of the program region (four beats, IDs
// in rotation, up to four outstanding) and checks the data against its own copy of the
// program; writes lines of a scratch area with a pattern and partial strobes, then reads them
// back and checks them. A mismatch is reported and stops the traffic.
module wh_stub_axi
  import wh_model_pkg::*;
  import wh_dv_pkg::*;
(
    input  logic         sys_clk_i,
    input  logic         sys_rst_i,
    output logic         axi_aw_valid_o,
    input  logic         axi_aw_ready_i,
    output logic [  2:0] axi_aw_id_o,
    output logic [ 39:0] axi_aw_addr_o,
    output logic         axi_w_valid_o,
    input  logic         axi_w_ready_i,
    output logic [127:0] axi_w_data_o,
    output logic [ 15:0] axi_w_strb_o,
    output logic         axi_w_last_o,
    input  logic         axi_b_valid_i,
    output logic         axi_ar_valid_o,
    input  logic         axi_ar_ready_i,
    output logic [  2:0] axi_ar_id_o,
    output logic [ 39:0] axi_ar_addr_o,
    input  logic         axi_r_valid_i,
    input  logic [  2:0] axi_r_id_i,
    input  logic [127:0] axi_r_data_i,
    input  logic         axi_r_last_i
);
  localparam bit [63:0] ScratchBase = 64'h8F00_0000;
  localparam int unsigned Lines = 64;

  wh_sparse_mem expect_mem = new();
  bit [63:0] line_of_id[8];
  int beat_of_id[8];
  bit busy_id[8];
  int outstanding;
  int next_line;
  int errors;
  int w_beat;
  bit writing;

  initial begin
    wh_program prog = new();
    string elf;
    string boot;
    string reason;
    void'($value$plusargs("boot=%s", boot));
    if ($value$plusargs("elf=%s", elf)) void'(prog.load(elf, boot, 1'b0, expect_mem, reason));
  end

  function automatic bit [127:0] pattern(bit [63:0] addr);
    return {addr ^ 64'hA5A5_0000_0000_0000, ~addr};
  endfunction

  always @(posedge sys_clk_i) begin
    if (sys_rst_i) begin
      axi_ar_valid_o <= 1'b0;
      axi_aw_valid_o <= 1'b0;
      axi_w_valid_o  <= 1'b0;
      outstanding = 0;
      next_line = 0;
      writing = 1'b0;
      w_beat = 0;
      foreach (busy_id[i]) busy_id[i] = 1'b0;
    end else if (errors == 0) begin
      // Read data: check each beat against the program image or the scratch pattern.
      if (axi_r_valid_i) begin
        bit [ 63:0] a;
        bit [127:0] want;
        a = line_of_id[axi_r_id_i] + 64'(16 * beat_of_id[axi_r_id_i]);
        want = (a >= ScratchBase) ? pattern(a) : {expect_mem.read(a + 8, 8), expect_mem.read(a, 8)};
        if (axi_r_data_i !== want) begin
          errors++;
          $display("STUB-AXI-ERROR read 0x%h got 0x%h want 0x%h", a, axi_r_data_i, want);
        end
        beat_of_id[axi_r_id_i]++;
        if (axi_r_last_i) begin
          busy_id[axi_r_id_i] = 1'b0;
          outstanding--;
        end
      end
      if (axi_ar_valid_o && axi_ar_ready_i) axi_ar_valid_o <= 1'b0;
      // New read: program lines first, then the scratch lines written earlier.
      if ((!axi_ar_valid_o || axi_ar_ready_i) && outstanding < 4 && next_line < 2 * Lines &&
          !writing) begin
        int id;
        bit [63:0] a;
        id = next_line % 8;
        a = (next_line < Lines) ? 64'h8000_0000 + 64'(64 * next_line) :
            ScratchBase + 64'(64 * (next_line - Lines));
        if (!busy_id[id]) begin
          busy_id[id] = 1'b1;
          line_of_id[id] = a;
          beat_of_id[id] = 0;
          outstanding++;
          axi_ar_valid_o <= 1'b1;
          axi_ar_id_o <= 3'(id);
          axi_ar_addr_o <= a[39:0];
          next_line++;
          if (next_line == Lines) writing = 1'b1;
        end
      end
      // Scratch writes between the two read phases: one line per burst.
      if (writing && outstanding == 0 && !axi_aw_valid_o && !axi_w_valid_o) begin
        if (w_beat < 4 * Lines) begin
          axi_aw_valid_o <= (w_beat % 4 == 0);
          axi_aw_id_o <= 3'(w_beat / 4);
          axi_aw_addr_o <= 40'(ScratchBase + 64'(16 * w_beat));
          axi_w_valid_o <= 1'b1;
          axi_w_data_o <= pattern(ScratchBase + 64'(16 * w_beat));
          axi_w_strb_o <= '1;
          axi_w_last_o <= (w_beat % 4 == 3);
        end else begin
          writing = 1'b0;
        end
      end
      if (axi_aw_valid_o && axi_aw_ready_i) axi_aw_valid_o <= 1'b0;
      if (axi_w_valid_o && axi_w_ready_i) begin
        axi_w_valid_o <= 1'b0;
        w_beat++;
      end
    end
  end
endmodule
