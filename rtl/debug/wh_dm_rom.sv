// Debug ROM: a constant table of 32 instructions at DebugBase + 0x800, read one 16-byte beat
// (four instructions) at a time. Hand-written machine code; the assembly of each word is in
// its comment. Every address is relative to an auipc (the region may sit at any 4 KiB-aligned
// DebugBase). The hart enters at 0x800 (halt, EBREAK in debug mode) or 0x808 (exception in
// debug mode). While halted the hart's s0 is in dscratch0 and s0 points into the region; the
// park loop writes HALTED on every turn (a debug module reset by dmactive sees the halted
// hart again) and polls FLAGS: on go it writes GOING, restores s0, executes FENCE.I (no stale
// line or MOP pointer of an earlier program survives) and jumps to the abstract-command
// program at 0x330; on resume it writes RESUMING, restores s0 and executes DRET.
// dscratch1 is nonzero only while an abstract program holds the hart's s0 in dscratch0 and a
// value of its own in s0 (a CSR write): the exception entry then keeps dscratch0; otherwise s0
// at the exception (the hart's, as a program buffer left it) is saved again. Both paths clear
// dscratch1. Latency: combinational.
module wh_dm_rom
  import wh_dbg_pkg::*;
(
    input  logic [RomBeatWidth-1:0] beat_i,  // beat within the ROM (offset bits 6:4)
    output logic [           127:0] data_o
);

  logic [31:0] rom[RomWords];

  assign rom[0]  = 32'h7b24_1073;  // 0x800 halt:   csrw  dscratch0, s0
  assign rom[1]  = 32'h01c0_006f;  // 0x804         j     clr
  assign rom[2]  = 32'h7b34_1473;  // 0x808 exc:    csrrw s0, dscratch1, s0
  assign rom[3]  = 32'h0004_1663;  // 0x80c         bnez  s0, signal
  assign rom[4]  = 32'h7b30_2473;  // 0x810         csrr  s0, dscratch1
  assign rom[5]  = 32'h7b24_1073;  // 0x814         csrw  dscratch0, s0
  assign rom[6]  = 32'h0000_0417;  // 0x818 signal: auipc s0, 0
  assign rom[7]  = 32'h8e04_2a23;  // 0x81c         sw    zero, -0x70c(s0)  # EXCEPTION
  assign rom[8]  = 32'h7b30_5073;  // 0x820 clr:    csrwi dscratch1, 0
  assign rom[9]  = 32'h0000_0417;  // 0x824 park:   auipc s0, 0
  assign rom[10] = 32'h8c04_2e23;  // 0x828         sw    zero, -0x724(s0)  # HALTED
  assign rom[11] = 32'h9dc4_2403;  // 0x82c         lw    s0, -0x624(s0)    # FLAGS
  assign rom[12] = 32'hfe04_0ae3;  // 0x830         beqz  s0, park
  assign rom[13] = 32'h0014_7413;  // 0x834         andi  s0, s0, 1         # go
  assign rom[14] = 32'h0004_1a63;  // 0x838         bnez  s0, go
  assign rom[15] = 32'h0000_0417;  // 0x83c resume: auipc s0, 0
  assign rom[16] = 32'h8c04_2623;  // 0x840         sw    zero, -0x734(s0)  # RESUMING
  assign rom[17] = 32'h7b20_2473;  // 0x844         csrr  s0, dscratch0
  assign rom[18] = 32'h7b20_0073;  // 0x848         dret
  assign rom[19] = 32'h0000_0417;  // 0x84c go:     auipc s0, 0
  assign rom[20] = 32'h8a04_2c23;  // 0x850         sw    zero, -0x748(s0)  # GOING
  assign rom[21] = 32'h7b20_2473;  // 0x854         csrr  s0, dscratch0
  assign rom[22] = 32'h0000_100f;  // 0x858         fence.i
  assign rom[23] = 32'had5f_f06f;  // 0x85c         j     0x330             # abstract

  // The unused words hold EBREAK, which re-enters the halt entry.
  for (genvar w = 24; w < RomWords; w++) begin : gen_unused
    assign rom[w] = InstrEbreak;
  end

  assign data_o = {rom[4*beat_i+3], rom[4*beat_i+2], rom[4*beat_i+1], rom[4*beat_i]};

endmodule
