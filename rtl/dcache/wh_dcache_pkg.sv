// L1 data cache: sizes derived from the configuration, address fields and types.
//
// A physical address splits into {tag, set, bank, byte}: bits [2:0] select the byte of an
// 8-byte word, [5:3] the word of the 64-byte line (and the data bank that holds it), the next
// DcIndexBits the set, the rest the tag. The data banks are addressed by {set, way}.
package wh_dcache_pkg;

  import wh_cfg_pkg::*;
  import wh_pkg::*;

  localparam int unsigned DcSets = DcacheBytes / (DcacheWays * LineBytes);
  localparam int unsigned DcOffsetBits = $clog2(LineBytes);
  localparam int unsigned DcIndexBits = $clog2(DcSets);
  localparam int unsigned DcTagBits = PAddrWidth - DcOffsetBits - DcIndexBits;
  localparam int unsigned DcWayBits = (DcacheWays > 1) ? $clog2(DcacheWays) : 1;
  localparam int unsigned DcWordBits = 3;  // byte offset within an 8-byte word
  localparam int unsigned DcBanks = LineBytes / 8;
  localparam int unsigned DcBankBits = $clog2(DcBanks);
  localparam int unsigned DcBankDepth = DcSets * DcacheWays;
  localparam int unsigned DcBankAddrBits = DcIndexBits + DcWayBits;
  localparam int unsigned DcLineBits = PAddrWidth - DcOffsetBits;
  localparam int unsigned DcMshrIdBits = (DcacheMshrs > 1) ? $clog2(DcacheMshrs) : 1;
  localparam int unsigned DcWbIdBits = (DcacheWbEntries > 1) ? $clog2(DcacheWbEntries) : 1;
  localparam int unsigned DcBeatBytes = AxiDataWidth / 8;
  localparam int unsigned DcBeats = LineBytes / DcBeatBytes;
  localparam int unsigned DcBeatBits = $clog2(DcBeats);
  localparam int unsigned DcLoadPipes = 2;
  // Lookup requesters of the MSHR file: load pipe 0, load pipe 1, store port.
  localparam int unsigned DcLookups = 3;
  localparam int unsigned DcLookupStore = 2;

  // wh_mem_if tags: refills use the MSHR index, write-backs the write-back entry index, and
  // the one device access in progress uses DcDeviceTag on either channel.
  localparam logic [3:0] DcDeviceTag = 4'd8;
  localparam logic [7:0] DcLineLen = 8'(DcBeats - 1);
  localparam logic [2:0] DcLineSize = 3'($clog2(DcBeatBytes));

  typedef logic [DcTagBits-1:0] dc_tag_t;
  typedef logic [DcIndexBits-1:0] dc_set_t;
  typedef logic [DcWayBits-1:0] dc_way_t;
  typedef logic [DcBankBits-1:0] dc_bank_t;
  typedef logic [DcBankAddrBits-1:0] dc_bank_addr_t;
  typedef logic [DcLineBits-1:0] dc_line_addr_t;
  typedef logic [DcMshrIdBits-1:0] dc_mshr_id_t;
  typedef logic [DcWbIdBits-1:0] dc_wb_id_t;
  typedef logic [DcBeatBits-1:0] dc_beat_t;
  typedef logic [LineBytes*8-1:0] dc_line_t;
  typedef logic [DcacheWays-1:0][DcTagBits-1:0] dc_tag_row_t;

endpackage
