// Shared L2 TLB: set-associative, 4 KiB leaf translations, one wh_ram_1p per way.
// Latency: a lookup in cycle T reads every way of the set; hit_o and entry_o are valid in
// T+1 (tags compared with the valid bits as they are in T+1). A fill writes one way in its
// cycle. A lookup and a fill are never in the same cycle (the MMU arbitrates the RAM port).
// Replacement: the first invalid way of the set, else a rotating way counter.
// sfence.vma: valid bits live in flops. All entries: every valid bit cleared. ASID only:
// every non-global entry cleared (any ASID: the ASIDs are in the RAM, so the filter is
// conservative). With an address: every way of the address's set cleared.
module wh_mmu_l2tlb
  import wh_mmu_pkg::*;
#(
    parameter int unsigned Entries = 1024,
    parameter int unsigned Ways    = 4
) (
    input  logic       clk_i,
    input  logic       rst_i,
    // Lookup
    input  logic       lookup_i,
    input  vpn_t       lookup_vpn_i,
    input  asid_t      lookup_asid_i,
    output logic       hit_o,
    output tlb_entry_t entry_o,
    // Fill (level 0 entries only)
    input  logic       fill_i,
    input  tlb_entry_t fill_entry_i,
    // Invalidation
    input  logic       sfence_i,
    input  logic       sfence_use_vpn_i,
    input  vpn_t       sfence_vpn_i,
    input  logic       sfence_use_asid_i
);

  localparam int unsigned Sets = Entries / Ways;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned TagWidth = VpnWidth - SetWidth;

  typedef logic [SetWidth-1:0] set_t;

  // What a way stores: the VPN bits above the set index and the translation.
  typedef struct packed {
    logic [TagWidth-1:0] tag;
    asid_t               asid;
    ppn_t                ppn;
    pte_perm_t           perm;
  } l2_entry_t;

  localparam int unsigned EntryWidth = $bits(l2_entry_t);

  logic       [    Sets-1:0] valid_q                                      [Ways];
  logic       [    Sets-1:0] global_q                                     [Ways];
  l2_entry_t                 rdata                                        [Ways];
  l2_entry_t                 wdata;
  set_t                      lookup_set;
  set_t                      fill_set;
  set_t                      sfence_set;
  vpn_t                      lookup_vpn_q;
  asid_t                     lookup_asid_q;
  logic       [    Ways-1:0] way_hit;
  logic       [    Ways-1:0] fill_way;
  logic       [    Ways-1:0] set_valid;
  logic       [    Ways-1:0] free_onehot;
  logic                      free_any;
  logic       [WayWidth-1:0] unused_free_idx;  // the one-hot form is used
  logic       [WayWidth-1:0] victim_q;
  tlb_entry_t                way_entry                                    [Ways];

  if (Entries < Ways || (Entries % Ways) != 0 || (1 << SetWidth) != Sets) begin : gen_check
    $error("wh_mmu_l2tlb: Entries must be a power-of-two multiple of Ways");
  end

  // Fills are 4 KiB leaves; a sfence address only selects a set.
  logic unused_fill_level;
  logic unused_sfence_vpn;
  assign unused_fill_level = ^fill_entry_i.level;
  assign unused_sfence_vpn = ^sfence_vpn_i[VpnWidth-1:SetWidth];

  assign lookup_set = lookup_vpn_i[SetWidth-1:0];
  assign fill_set = fill_entry_i.vpn[SetWidth-1:0];
  assign sfence_set = sfence_vpn_i[SetWidth-1:0];

  assign wdata.tag = fill_entry_i.vpn[VpnWidth-1:SetWidth];
  assign wdata.asid = fill_entry_i.asid;
  assign wdata.ppn = fill_entry_i.ppn;
  assign wdata.perm = fill_entry_i.perm;

  // Fill way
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

  assign fill_way = free_any ? free_onehot : (Way0 << victim_q);

  for (genvar w = 0; w < Ways; w++) begin : gen_way
    wh_ram_1p #(
        .Width(EntryWidth),
        .Depth(Sets)
    ) i_ram (
        .clk_i  (clk_i),
        .en_i   (lookup_i || (fill_i && fill_way[w])),
        .we_i   (fill_i),
        .addr_i (fill_i ? fill_set : lookup_set),
        .wdata_i(wdata),
        .rdata_o(rdata[w])
    );

    // Compare in T+1 with the request registered in T.
    assign way_hit[w] = valid_q[w][lookup_vpn_q[SetWidth-1:0]] &&
                        (rdata[w].tag == lookup_vpn_q[VpnWidth-1:SetWidth]) &&
                        (rdata[w].perm.g || (rdata[w].asid == lookup_asid_q));
    assign way_entry[w] = '{
            vpn: lookup_vpn_q,
            asid: rdata[w].asid,
            level: 2'd0,
            ppn: rdata[w].ppn,
            perm: rdata[w].perm
        };

    always_ff @(posedge clk_i) begin
      if (rst_i) begin
        valid_q[w] <= '0;
      end else if (sfence_i) begin
        if (sfence_use_vpn_i) begin
          valid_q[w][sfence_set] <= 1'b0;
        end else if (sfence_use_asid_i) begin
          valid_q[w] <= valid_q[w] & global_q[w];
        end else begin
          valid_q[w] <= '0;
        end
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
    if (lookup_i) begin
      lookup_vpn_q  <= lookup_vpn_i;
      lookup_asid_q <= lookup_asid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      victim_q <= '0;
    end else if (fill_i && !free_any) begin
      victim_q <= victim_q + 1'b1;
    end
  end

  assign hit_o = |way_hit;

  wh_onehot_mux #(
      .T(tlb_entry_t),
      .N(Ways)
  ) i_hit_mux (
      .sel_i (way_hit),
      .data_i(way_entry),
      .data_o(entry_o)
  );

endmodule
