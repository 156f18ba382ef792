// Shared L2 TLB: set-associative, leaf translations of every page size (4 KiB, 2 MiB, 1 GiB),
// one wh_ram_1p per way. A leaf of level L is stored in the set given by the VPN bits just
// above its page size (VPN[9L +: SetWidth]), so a lookup names the level it probes.
// Latency: a lookup in cycle T reads every way of the set; hit_o and entry_o are valid in T+1
// (compared with the valid bits as they are in T+1). A fill writes one way in its cycle.
// Handshakes: lookups and fills only while busy_o is low, never in the same cycle (the MMU
// arbitrates the RAM port). present_o[L]: the array may hold a leaf of level L (set by a fill,
// cleared by a fence of every entry), so walkers skip the probes of absent sizes.
// Replacement: the way fill_way_i names (an entry replaced after its A/D update), else the
// first invalid way of the set, else a rotating way counter. hit_way_o: the way that hit.
// sfence.vma clears exactly the entries it names. Valid and G bits are flops. Neither address
// nor ASID: every valid bit in the fence cycle. An address (with or without an ASID): the
// three sets that can hold a leaf of the address are read and compared (busy 4 cycles). An
// ASID only: every set is read and compared in turn, global entries kept (busy Sets + 1
// cycles). A fence that arrives during a scan waits (one is held) and is scanned after it; a
// third one clears every entry (rare; always safe).
module wh_mmu_l2tlb
  import wh_mmu_pkg::*;
#(
    parameter int unsigned Entries = 1024,
    parameter int unsigned Ways    = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_i,
    // Lookup
    input  logic                    lookup_i,
    input  vpn_t                    lookup_vpn_i,
    input  asid_t                   lookup_asid_i,
    input  level_t                  lookup_level_i,
    output logic                    hit_o,
    output tlb_entry_t              entry_o,
    output logic       [  Ways-1:0] hit_way_o,
    // Fill
    input  logic                    fill_i,
    input  tlb_entry_t              fill_entry_i,
    input  logic       [  Ways-1:0] fill_way_i,         // one-hot way to write, or none
    // State
    output logic                    busy_o,
    output logic       [Levels-1:0] present_o,
    // Invalidation
    input  logic                    sfence_i,
    input  logic                    sfence_use_vpn_i,
    input  vpn_t                    sfence_vpn_i,
    input  logic                    sfence_use_asid_i,
    input  asid_t                   sfence_asid_i
);

  localparam int unsigned Sets = Entries / Ways;
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned EntryWidth = $bits(tlb_entry_t);

  typedef logic [SetWidth-1:0] set_t;

  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_ADDR,  // reading the sets of the three levels of an address
    SCRUB_ASID   // reading every set
  } scrub_e;

  logic       [    Sets-1:0] valid_q                                                       [Ways];
  logic       [    Sets-1:0] global_q                                                      [Ways];
  tlb_entry_t                rdata                                                         [Ways];
  set_t                      lookup_set;
  set_t                      fill_set;
  set_t                      read_set;
  logic                      read_en;
  set_t                      read_set_q;
  vpn_t                      lookup_vpn_q;
  asid_t                     lookup_asid_q;
  level_t                    lookup_level_q;
  logic       [    Ways-1:0] way_hit;
  logic       [    Ways-1:0] fill_way;
  logic       [    Ways-1:0] set_valid;
  logic       [    Ways-1:0] free_onehot;
  logic                      free_any;
  logic       [WayWidth-1:0] unused_free_idx;  // the one-hot form is used
  logic       [WayWidth-1:0] victim_q;
  logic       [  Levels-1:0] present_q;

  // Scrub state
  scrub_e                    scrub_q;
  scrub_e                    scrub_d;
  set_t                      scrub_ptr_q;  // ASID scan: next set; address scan: next level
  set_t                      scrub_ptr_d;
  logic                      scrub_read;
  set_t                      scrub_set;
  logic                      scrub_cmp_q;  // the RAM output holds a set to compare
  logic                      scrub_all;  // clear every entry this cycle
  vpn_t                      scrub_vpn_q;
  logic                      scrub_use_vpn_q;
  logic                      scrub_use_asid_q;
  asid_t                     scrub_asid_q;
  logic       [    Ways-1:0] scrub_clear;
  logic                      scanning;  // an address or ASID scan is in progress
  logic                      start_now;  // a fence starts its scan this cycle
  logic                      start_pend;  // ... the held fence does
  logic                      start_scan;
  logic                      start_use_vpn;
  logic                      pend_q;  // a fence that arrived during a scan waits for it
  vpn_t                      pend_vpn_q;
  logic                      pend_use_vpn_q;
  logic                      pend_use_asid_q;
  asid_t                     pend_asid_q;

  if (Entries < Ways || (Entries % Ways) != 0 || (1 << SetWidth) != Sets) begin : gen_check
    $error("wh_mmu_l2tlb: Entries must be a power-of-two multiple of Ways");
  end
  if (Sets < 4) begin : gen_sets_check
    $error("wh_mmu_l2tlb: at least 4 sets (the address scrub counts levels in a set index)");
  end
  if (SetWidth > VpnPartWidth) begin : gen_set_check
    $error("wh_mmu_l2tlb: at most 512 sets (the index of a 1 GiB leaf is VPN[2])");
  end

  // Set of a leaf of the given level
  function automatic set_t set_of(vpn_t vpn, level_t level);
    logic unused_vpn;  // the bits above the index of each level are the tag
    unused_vpn = ^vpn;
    unique case (level)
      2'd0:    return vpn[0+:SetWidth];
      2'd1:    return vpn[VpnPartWidth+:SetWidth];
      default: return vpn[2*VpnPartWidth+:SetWidth];
    endcase
  endfunction

  assign lookup_set = set_of(lookup_vpn_i, lookup_level_i);
  assign fill_set = set_of(fill_entry_i.vpn, fill_entry_i.level);

  // ---------------------------------------------------------------------------------------
  // Fence scrub
  // ---------------------------------------------------------------------------------------
  assign scanning = (scrub_q != SCRUB_IDLE);
  assign scrub_all = sfence_i && ((!sfence_use_vpn_i && !sfence_use_asid_i) ||
                                  (scanning && pend_q));
  // The held fence starts once the scan is over and the compare of its last set is done
  // (that compare still reads the fence registers of the scan).
  assign start_now = sfence_i && !scrub_all && !scanning;
  assign start_pend = pend_q && !scanning && !scrub_cmp_q && !sfence_i;
  assign start_scan = start_now || start_pend;
  assign start_use_vpn = start_pend ? pend_use_vpn_q : sfence_use_vpn_i;

  always_ff @(posedge clk_i) begin
    if (rst_i || scrub_all) begin
      pend_q <= 1'b0;
    end else if (sfence_i && scanning) begin
      pend_q <= 1'b1;
    end else if (start_pend) begin
      pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sfence_i && scanning) begin
      pend_vpn_q      <= sfence_vpn_i;
      pend_use_vpn_q  <= sfence_use_vpn_i;
      pend_use_asid_q <= sfence_use_asid_i;
      pend_asid_q     <= sfence_asid_i;
    end
  end

  always_comb begin
    scrub_d     = scrub_q;
    scrub_ptr_d = scrub_ptr_q;
    scrub_read  = 1'b0;
    scrub_set   = scrub_ptr_q;
    if (scrub_all) begin
      scrub_d = SCRUB_IDLE;
    end else if (start_scan) begin
      scrub_d     = start_use_vpn ? SCRUB_ADDR : SCRUB_ASID;
      scrub_ptr_d = '0;
    end else begin
      unique case (scrub_q)
        SCRUB_ADDR: begin
          scrub_read  = 1'b1;
          scrub_set   = set_of(scrub_vpn_q, level_t'(scrub_ptr_q));
          scrub_ptr_d = scrub_ptr_q + 1'b1;
          if (scrub_ptr_q == set_t'(Levels - 1)) scrub_d = SCRUB_IDLE;
        end
        SCRUB_ASID: begin
          scrub_read  = 1'b1;
          scrub_ptr_d = scrub_ptr_q + 1'b1;
          if (scrub_ptr_q == set_t'(Sets - 1)) scrub_d = SCRUB_IDLE;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      scrub_q     <= SCRUB_IDLE;
      scrub_cmp_q <= 1'b0;
    end else begin
      scrub_q     <= scrub_d;
      scrub_cmp_q <= scrub_read;
    end
  end

  always_ff @(posedge clk_i) begin
    scrub_ptr_q <= scrub_ptr_d;
  end

  always_ff @(posedge clk_i) begin
    if (start_pend) begin
      scrub_vpn_q      <= pend_vpn_q;
      scrub_use_vpn_q  <= pend_use_vpn_q;
      scrub_use_asid_q <= pend_use_asid_q;
      scrub_asid_q     <= pend_asid_q;
    end else if (start_now) begin
      scrub_vpn_q      <= sfence_vpn_i;
      scrub_use_vpn_q  <= sfence_use_vpn_i;
      scrub_use_asid_q <= sfence_use_asid_i;
      scrub_asid_q     <= sfence_asid_i;
    end
  end

  // Compare stage of the scrub: the entries of the set read in the previous cycle that the
  // fence names.
  for (genvar w = 0; w < Ways; w++) begin : gen_scrub_cmp
    logic addr_hit;
    logic asid_hit;
    assign addr_hit = !scrub_use_vpn_q || (((rdata[w].vpn ^ scrub_vpn_q) & level_mask(
        rdata[w].level
    )) == '0);
    assign asid_hit = !scrub_use_asid_q ||
                      (!global_q[w][read_set_q] && (rdata[w].asid == scrub_asid_q));
    assign scrub_clear[w] = scrub_cmp_q && addr_hit && asid_hit;
  end

  assign busy_o = scanning || scrub_cmp_q || pend_q;

  // ---------------------------------------------------------------------------------------
  // Array
  // ---------------------------------------------------------------------------------------
  for (genvar w = 0; w < Ways; w++) begin : gen_set_valid
    assign set_valid[w] = valid_q[w][fill_set];
  end

  wh_prio_enc #(
      .N(Ways)
  ) i_free (
      .req_i   (~set_valid),
      .onehot_o(free_onehot),
      .idx_o   (unused_free_idx),
      .valid_o (free_any)
  );

  localparam logic [Ways-1:0] Way0 = 1;

  assign fill_way = (|fill_way_i) ? fill_way_i : free_any ? free_onehot : (Way0 << victim_q);
  assign read_en  = lookup_i || scrub_read;
  assign read_set = scrub_read ? scrub_set : lookup_set;

  for (genvar w = 0; w < Ways; w++) begin : gen_way
    wh_ram_1p #(
        .Width(EntryWidth),
        .Depth(Sets)
    ) i_ram (
        .clk_i  (clk_i),
        .en_i   (read_en || (fill_i && fill_way[w])),
        .we_i   (fill_i),
        .addr_i (fill_i ? fill_set : read_set),
        .wdata_i(fill_entry_i),
        .rdata_o(rdata[w])
    );

    // Compare in T+1 with the request registered in T.
    assign way_hit[w] = valid_q[w][read_set_q] && (rdata[w].level == lookup_level_q) && tlb_match(
        rdata[w].vpn,
        rdata[w].asid,
        rdata[w].level,
        global_q[w][read_set_q],
        lookup_vpn_q,
        lookup_asid_q
    );

    always_ff @(posedge clk_i) begin
      if (rst_i || scrub_all) begin
        valid_q[w] <= '0;
      end else if (scrub_clear[w]) begin
        valid_q[w][read_set_q] <= 1'b0;
      end else if (fill_i && fill_way[w]) begin
        valid_q[w][fill_set] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (fill_i && fill_way[w]) begin
        global_q[w][fill_set] <= fill_entry_i.perm.g;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_en) begin
      read_set_q <= read_set;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_i) begin
      lookup_vpn_q   <= lookup_vpn_i;
      lookup_asid_q  <= lookup_asid_i;
      lookup_level_q <= lookup_level_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      victim_q <= '0;
    end else if (fill_i && !free_any && !(|fill_way_i)) begin
      victim_q <= victim_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || scrub_all) begin
      present_q <= '0;
    end else if (fill_i) begin
      present_q[fill_entry_i.level] <= 1'b1;
    end
  end

  assign present_o = present_q;
  assign hit_o     = |way_hit;
  assign hit_way_o = way_hit;

  wh_onehot_mux #(
      .T(tlb_entry_t),
      .N(Ways)
  ) i_hit_mux (
      .sel_i (way_hit),
      .data_i(rdata),
      .data_o(entry_o)
  );

endmodule
