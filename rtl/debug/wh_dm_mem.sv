// Debug module memory: what the hart sees in the debug memory region, one 16-byte beat per
// access, on two read ports (instruction-cache and data-cache routers) and one write port
// (data-cache router). Map (offsets from DebugBase, documented in the debug unit's page):
// 0x100 HALTED, 0x104 GOING, 0x108 RESUMING, 0x10c EXCEPTION (written by the debug ROM; a
// write of any byte of the word is the event), 0x200 FLAGS (bit 0 go, bit 1 resume),
// 0x330 abstract-command program (12 words), 0x360 program buffer (8 words), 0x380 EBREAK
// (implicit, after the program buffer), 0x388 data0, 0x38c data1, 0x800 debug ROM
// (32 words); every other offset reads 0 and ignores writes.
// Reads have no side effect, so line fills and next-line prefetches of the instruction
// cache are harmless. Latency: combinational (events and data-register writes are one-cycle
// pulses in the cycle of the write; the registers they change sit in wh_dm_regs).
module wh_dm_mem
  import wh_dbg_pkg::*;
(
    // Read ports
    input  dm_beat_t                           rd0_beat_i,
    output logic     [            127:0]       rd0_data_o,
    input  dm_beat_t                           rd1_beat_i,
    output logic     [            127:0]       rd1_data_o,
    // Write port
    input  logic                               wr_valid_i,
    input  dm_beat_t                           wr_beat_i,
    input  logic     [            127:0]       wr_data_i,
    input  logic     [             15:0]       wr_strb_i,
    // Contents from the debug module registers
    input  logic                               flag_go_i,
    input  logic                               flag_resume_i,
    input  logic     [AbstractWords-1:0][31:0] abstract_i,
    input  logic     [              7:0][31:0] progbuf_i,
    input  logic     [              1:0][31:0] data_i,
    // Events and data writes from the hart
    output logic                               halted_o,
    output logic                               going_o,
    output logic                               resuming_o,
    output logic                               exception_o,
    output logic     [              7:0]       data_we_o,      // byte enables of {data1, data0}
    output logic     [             63:0]       data_wdata_o
);

  localparam dm_beat_t BeatEvents = DmemHalted[DmOffsetWidth-1:4];
  localparam dm_beat_t BeatFlags = DmemFlags[DmOffsetWidth-1:4];
  localparam dm_beat_t BeatAbstract = DmemAbstract[DmOffsetWidth-1:4];
  localparam dm_beat_t BeatProgbuf = DmemProgbuf[DmOffsetWidth-1:4];
  localparam dm_beat_t BeatData = DmemImpebreak[DmOffsetWidth-1:4];
  localparam dm_beat_t BeatRom = DmemRom[DmOffsetWidth-1:4];

  logic [127:0] rom0;
  logic [127:0] rom1;

  wh_dm_rom i_rom0 (
      .beat_i(rd0_beat_i[RomBeatWidth-1:0]),
      .data_o(rom0)
  );

  wh_dm_rom i_rom1 (
      .beat_i(rd1_beat_i[RomBeatWidth-1:0]),
      .data_o(rom1)
  );

  function automatic logic [127:0] read_beat(dm_beat_t beat, logic [127:0] rom);
    logic [127:0] d;
    d = '0;
    if (beat[BeatIdxWidth-1:RomBeatWidth] == BeatRom[BeatIdxWidth-1:RomBeatWidth]) begin
      d = rom;
    end else begin
      unique case (beat)
        BeatFlags: begin
          d[FlagGo]     = flag_go_i;
          d[FlagResume] = flag_resume_i;
        end
        BeatAbstract:     d = abstract_i[3:0];
        BeatAbstract + 1: d = abstract_i[7:4];
        BeatAbstract + 2: d = abstract_i[11:8];
        BeatProgbuf:      d = progbuf_i[3:0];
        BeatProgbuf + 1:  d = progbuf_i[7:4];
        BeatData:         d = {data_i[1], data_i[0], 32'h0, InstrEbreak};
        default:          d = '0;
      endcase
    end
    return d;
  endfunction

  assign rd0_data_o = read_beat(rd0_beat_i, rom0);
  assign rd1_data_o = read_beat(rd1_beat_i, rom1);

  // Events: a write to any byte of the word
  assign halted_o = wr_valid_i && (wr_beat_i == BeatEvents) && (|wr_strb_i[3:0]);
  assign going_o = wr_valid_i && (wr_beat_i == BeatEvents) && (|wr_strb_i[7:4]);
  assign resuming_o = wr_valid_i && (wr_beat_i == BeatEvents) && (|wr_strb_i[11:8]);
  assign exception_o = wr_valid_i && (wr_beat_i == BeatEvents) && (|wr_strb_i[15:12]);

  assign data_we_o = (wr_valid_i && (wr_beat_i == BeatData)) ? wr_strb_i[15:8] : '0;
  assign data_wdata_o = wr_data_i[127:64];

  // The low half of a beat holds only the event words and the read-only EBREAK.
  logic unused_wr_low;
  assign unused_wr_low = ^wr_data_i[63:0];

endmodule
