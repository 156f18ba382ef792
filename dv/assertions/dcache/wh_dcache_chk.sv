// Checker for wh_dcache, bound by module type (wh_dcache_bind.sv).
// Bus: AR, AW and W hold valid and payload until ready. Load ports: a response is exactly one
// of hit, miss, nack, and an error comes with hit. MSHRs: no two live MSHRs hold one line.
// Install engine: a dirty victim is pushed only into a free write-back entry; the store port
// answers only a request in service or a store it accepts in that cycle. Refill hazard: a
// refill read (AR of an MSHR tag) is never sent for a line that a write-back entry holds
// until its B response, and a write-back burst (AW) is never sent for a line whose refill is
// in flight. Store pipeline: its bank read and write never share a bank; store bytes merge
// only into a live MSHR. Prefetch: offered to every pipe or none, it takes a pipe only when
// no demand load or walker read wants that pipe, and its lookup reads no data bank.
module wh_dcache_chk
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_dcache_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_i,
    // Bus
    input logic                                     ar_valid,
    input logic                                     ar_ready,
    input paddr_t                                   ar_addr,
    input logic          [                3:0]      ar_tag,
    input logic                                     aw_valid,
    input logic                                     aw_ready,
    input paddr_t                                   aw_addr,
    input logic                                     w_valid,
    input logic                                     w_ready,
    input logic                                     w_last,
    // Load responses of the two pipes
    input logic          [    DcLoadPipes-1:0]      resp_valid,
    input logic          [    DcLoadPipes-1:0]      resp_hit,
    input logic          [    DcLoadPipes-1:0]      resp_miss,
    input logic          [    DcLoadPipes-1:0]      resp_nack,
    input logic          [    DcLoadPipes-1:0]      resp_err,
    // MSHRs
    input logic          [    DcacheMshrs-1:0][2:0] mshr_state,
    input dc_line_addr_t [    DcacheMshrs-1:0]      mshr_line,
    // Install and store port
    input logic                                     wbb_push,
    input logic                                     wbb_free,
    input logic          [DcacheWbEntries-1:0]      wbb_busy,
    input dc_line_addr_t [DcacheWbEntries-1:0]      wbb_line,
    input logic                                     st_resp_valid,
    input logic                                     st_accept,
    input logic                                     st_bank_re,
    input dc_bank_t                                 st_bank_rd,
    input logic                                     st_bank_we,
    input dc_bank_t                                 st_bank_wr,
    input logic                                     mg_valid,
    input dc_mshr_id_t                              mg_mshr,
    input logic          [                4:0]      st_state,
    // Prefetch offer (T) and lookup (T+1)
    input logic          [    DcLoadPipes-1:0]      pf_pipe,
    input logic          [    DcLoadPipes-1:0]      pf_take,
    input logic          [    DcLoadPipes-1:0]      pipe_busy,
    input logic          [    DcLoadPipes-1:0]      pf_s1,
    input logic          [    DcLoadPipes-1:0]      s1_read
);

  localparam logic [2:0] MshrFree = 3'd0;

  localparam logic [2:0] MshrData = 3'd2;

  logic dup_line;
  logic ar_in_wbb;
  logic aw_in_mshr;

  // The line of a refill read against the write-back entries waiting for their B, and the
  // line of a write-back burst against the refills in flight
  always_comb begin
    ar_in_wbb  = 1'b0;
    aw_in_mshr = 1'b0;
    for (int i = 0; i < DcacheWbEntries; i++) begin
      if (wbb_busy[i] && (wbb_line[i] == ar_addr[PAddrWidth-1:DcOffsetBits])) begin
        ar_in_wbb = 1'b1;
      end
    end
    for (int i = 0; i < DcacheMshrs; i++) begin
      if ((mshr_state[i] == MshrData) && (mshr_line[i] == aw_addr[PAddrWidth-1:DcOffsetBits])) begin
        aw_in_mshr = 1'b1;
      end
    end
  end

  always_comb begin
    dup_line = 1'b0;
    for (int i = 0; i < DcacheMshrs; i++) begin
      for (int j = i + 1; j < DcacheMshrs; j++) begin
        if ((mshr_state[i] != MshrFree) && (mshr_state[j] != MshrFree) &&
            (mshr_line[i] == mshr_line[j])) begin
          dup_line = 1'b1;
        end
      end
    end
  end

  DcArHeld_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (ar_valid && !ar_ready) |=> (ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_tag
  )));
  DcAwHeld_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (aw_valid && !aw_ready) |=> (aw_valid && $stable(
      aw_addr
  )));
  DcWHeld_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (w_valid && !w_ready) |=> (w_valid && $stable(
      w_last
  )));

  for (genvar p = 0; p < DcLoadPipes; p++) begin : gen_pipe
    DcLoadRespOneHot_A :
    assert property (@(posedge clk_i) disable iff (rst_i) resp_valid[p] |-> $onehot(
        {resp_hit[p], resp_miss[p], resp_nack[p]}
    ));
    DcLoadErrIsHit_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (resp_valid[p] && resp_err[p]) |-> resp_hit[p]);
  end

  DcRefillAfterWriteBack_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (ar_valid && (ar_tag != DcDeviceTag)) |-> !ar_in_wbb);
  DcWriteBackAfterRefill_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (aw_valid && aw_ready) |-> !aw_in_mshr);

  // Store pipeline: its read and its write never share a bank (one port each); store bytes
  // are merged only into a live MSHR.
  DcStoreBanksApart_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (st_bank_re && st_bank_we) |-> (st_bank_rd != st_bank_wr));
  DcMergeLive_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    mg_valid |-> (mshr_state[mg_mshr] != MshrFree));

  DcPrefetchAllPipes_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (pf_pipe == '0) || (&pf_pipe));
  DcPrefetchTakesFree_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (pf_take & ~(pf_pipe & ~pipe_busy)) == '0);
  DcPrefetchNoData_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (pf_s1 & s1_read) == '0);

  DcMshrLineUnique_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !dup_line);
  DcWbbPushFree_A :
  assert property (@(posedge clk_i) disable iff (rst_i) wbb_push |-> wbb_free);
  DcStoreRespBusy_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    st_resp_valid |-> ((st_state != 5'd0) || st_accept));

endmodule
