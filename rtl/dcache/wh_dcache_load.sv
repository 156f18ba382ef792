// Load side of the L1 data cache: the load ports and the page walkers mapped onto the two
// load pipes, the lookup outcome of each pipe, the responses and refill notifications of the
// ports, and the walkers' refill-error records.
// Mapping, cycle T: load port p takes pipe p; the walker takes pipe 1 when load port 1 is
// idle, else pipe 0 when load port 0 is idle, else it is refused (answered nack in T+2); a
// prefetch offered to the pipes (pf_pipe_i, from the prefetcher's registered state) takes
// each pipe that neither its load port nor the walker wants (pf_take_o, which the prefetcher
// only registers). Pipe 1 is refused when both pipes read different
// words of one bank (compared in T+1 from the pipes' registers), both pipes when the install
// engine writes the tags in T.
// A load port's kill in T+1 (from a register of the load-store unit) cancels its request
// of T: no lookup outcome, no response, no event; the request still held its pipe and bank
// in T (the requests do not wait for the unit's kill).
// Lookup, T+1: hit, miss into an MSHR (lk_valid_o to the MSHR file, answered by lk_ok_i,
// lk_full_i, lk_mshr_i in the same cycle), or nack (bank taken by the store port or the
// install engine, no MSHR, the line of an answered store not yet written). A walker read of a
// line whose refill failed while it waited is answered with an error. Response, T+2: hit data
// from the bank the pipe read (bank_rdata_i).
module wh_dcache_load
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    // Load ports and page-walker port
    wh_dc_load_if.dcache ld0_i,
    wh_dc_load_if.dcache ld1_i,
    wh_dc_load_if.dcache ptw_i,
    input logic ptw_hold_i,  // walker waits
    // Prefetch: offer in T, the pipe taken, lookup in T+1, response in T+2
    input logic [DcLoadPipes-1:0] pf_pipe_i,
    input paddr_t pf_paddr_i,
    output logic [DcLoadPipes-1:0] pf_take_o,
    input logic [DcLoadPipes-1:0] pf_s1_i,
    input logic [DcLoadPipes-1:0] pf_resp_i,
    // Tag copy writes of the install engine
    input logic tag_we_i,
    input dc_set_t tag_wset_i,
    input dc_tag_row_t tag_wdata_i,
    output logic conflict_o,  // bank conflict of T, counted in T+1 (event)
    // Line state and the other users of the banks
    input logic [DcSets-1:0][DcacheWays-1:0] valid_i,
    input logic ins_busy_i,
    input logic [DcBanks-1:0] st_bank_busy_i,
    input logic [2:0] st_hz_valid_i,
    input dc_line_addr_t [2:0] st_hz_line_i,
    // Lookup stage of the pipes
    output logic [DcLoadPipes-1:0] s1_valid_o,
    output paddr_t [DcLoadPipes-1:0] s1_paddr_o,
    output logic [DcLoadPipes-1:0] s1_src_o,  // not a demand load
    output logic [DcLoadPipes-1:0] s1_early_nack_o,
    output logic [DcLoadPipes-1:0] s1_hit_o,
    output dc_way_t [DcLoadPipes-1:0] s1_way_o,
    output logic [DcLoadPipes-1:0] s1_read_o,  // reads its bank
    output logic [DcLoadPipes-1:0] s1_ptw_o,  // a walker read
    // MSHR lookup of the pipes
    output logic [DcLoadPipes-1:0] lk_valid_o,
    output dc_line_addr_t [DcLoadPipes-1:0] lk_line_o,
    input logic [DcLoadPipes-1:0] lk_ok_i,
    input logic [DcLoadPipes-1:0] lk_full_i,
    input dc_mshr_id_t [DcLoadPipes-1:0] lk_mshr_i,
    // Data banks
    input logic [DcBanks-1:0][63:0] bank_rdata_i,
    // Refills of the install engine
    input logic refill_valid_i,
    input dc_mshr_id_t refill_mshr_i,
    input logic refill_err_i,
    input dc_line_addr_t fill_line_i,
    // A walker read answered with a bus error (event)
    output logic ptw_bus_err_o
);

  localparam int unsigned P = DcLoadPipes;

  if (DcLoadPipes != 2) begin : gen_pipe_check
    $error("wh_dcache_load: the port mapping is written for two load pipes");
  end

  logic [P-1:0] pipe_busy;  // a demand load or walker read wants the pipe
  logic [P-1:0] pipe_req;
  paddr_t [P-1:0] pipe_paddr;
  logic [P-1:0] pipe_src;  // 1: the request is not a demand load
  logic [P-1:0] pipe_nack_t;  // refused in T
  logic [P-1:0] s1_busy_q;  // the request of T was a demand load or walker read
  logic conflict;  // T+1: both requests of T read different words of one bank
  logic [P-1:0] s1_conflict;  // refused for a bank conflict (pipe 1 only)
  logic [P-1:0] pipe_early_nack;  // refused in T, registered by the pipe
  logic [P-1:0] pipe_s1_valid;  // lookup stage of the pipe, before the port's cancel
  logic ptw_on0;
  logic ptw_on1;
  logic ptw_refused;
  logic [1:0] ptw_refused_q;
  logic [P-1:0][DcacheWays-1:0] s1_way_valid;
  logic [P-1:0] s1_kill;
  logic [P-1:0] s1_nack;
  logic [P-1:0] s1_bank_busy;
  logic [P-1:0] s1_hz;  // line of an unwritten store
  // Responses of the pipes (also the checker's view)
  logic [P-1:0] r_valid;
  logic [P-1:0] r_hit;
  logic [P-1:0] r_miss;
  logic [P-1:0] r_nack;
  logic [P-1:0] r_err;
  logic [P-1:0] r_src;
  dc_mshr_id_t [P-1:0] r_mshr;
  dc_bank_t [P-1:0] r_bank;
  logic [P-1:0][63:0] r_data;
  // Walkers waiting on an MSHR, and the lines whose refill failed while one waited
  logic [DcacheMshrs-1:0] ptw_wait_q;
  logic [DcacheMshrs-1:0] ptw_err_q;
  dc_line_addr_t [DcacheMshrs-1:0] ptw_err_line_q;
  logic [P-1:0] s1_err;
  logic [P-1:0][DcacheMshrs-1:0] s1_err_hit;

  assign ptw_on1 = ptw_i.req_valid && !ptw_hold_i && !ld1_i.req_valid;
  assign ptw_on0 = ptw_i.req_valid && !ptw_hold_i && ld1_i.req_valid && !ld0_i.req_valid;
  assign ptw_refused = ptw_i.req_valid && (ptw_hold_i || (ld1_i.req_valid && ld0_i.req_valid));

  // Pipe priority: the load port, then the walker, then the prefetch offered from the
  // prefetcher's registered state; an offer that finds its pipe taken is lost, which the
  // prefetcher learns from pf_take_o in the next cycle.
  assign pipe_busy[0] = ld0_i.req_valid || ptw_on0;
  assign pipe_busy[1] = ld1_i.req_valid || ptw_on1;
  assign pf_take_o = pf_pipe_i & ~pipe_busy;
  assign pipe_req[0] = pipe_busy[0] || pf_pipe_i[0];
  assign pipe_paddr[0] = ld0_i.req_valid ? ld0_i.req_paddr :
                         (ptw_on0 ? ptw_i.req_paddr : pf_paddr_i);
  assign pipe_src[0] = !ld0_i.req_valid;
  assign pipe_req[1] = pipe_busy[1] || pf_pipe_i[1];
  assign pipe_paddr[1] = ld1_i.req_valid ? ld1_i.req_paddr :
                         (ptw_on1 ? ptw_i.req_paddr : pf_paddr_i);
  assign pipe_src[1] = !ld1_i.req_valid;

  // A tag write in T replaces the tag read of every pipe.
  assign pipe_nack_t[0] = tag_we_i;
  assign pipe_nack_t[1] = tag_we_i;

  // Bank conflict: same bank, different 8-byte word, between two reads that need data (a
  // prefetch needs none). The requests' addresses arrive late in T (adder, DTLB), so the
  // compare is made in T+1 from the pipes' address registers, beside the tag compare; it
  // refuses pipe 1 through its early nack, before the bank read and the MSHR search.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s1_busy_q <= '0;
    end else begin
      s1_busy_q <= pipe_busy;
    end
  end
  assign conflict = s1_busy_q[0] && s1_busy_q[1] &&
      (s1_paddr_o[0][DcWordBits+:DcBankBits] == s1_paddr_o[1][DcWordBits+:DcBankBits]) &&
      (s1_paddr_o[0][PAddrWidth-1:DcWordBits] != s1_paddr_o[1][PAddrWidth-1:DcWordBits]);
  assign s1_conflict = {conflict, 1'b0};

  // The event counts a refusal of pipe 1 in T+1 unless that request was cancelled: the
  // requests of T do not wait for the load-store unit's kill, which reaches the cache as the
  // port's kill one cycle later.
  assign conflict_o = conflict && !s1_kill[1];

  for (genvar p = 0; p < P; p++) begin : gen_pipe
    wh_dcache_load_pipe u_pipe (
        .clk_i          (clk_i),
        .rst_i          (rst_i),
        .req_valid_i    (pipe_req[p]),
        .req_paddr_i    (pipe_paddr[p]),
        .req_src_i      (pipe_src[p]),
        .req_nack_i     (pipe_nack_t[p]),
        .tag_we_i       (tag_we_i),
        .tag_wset_i     (tag_wset_i),
        .tag_wdata_i    (tag_wdata_i),
        .s1_valid_o     (pipe_s1_valid[p]),
        .s1_paddr_o     (s1_paddr_o[p]),
        .s1_src_o       (s1_src_o[p]),
        .s1_early_nack_o(pipe_early_nack[p]),
        .s1_way_valid_i (s1_way_valid[p]),
        .s1_hit_o       (s1_hit_o[p]),
        .s1_way_o       (s1_way_o[p]),
        .s1_kill_i      (s1_kill[p]),
        .s1_nack_i      (s1_nack[p]),
        .s1_miss_i      (lk_ok_i[p]),
        .s1_err_i       (s1_err[p]),
        .s1_mshr_i      (lk_mshr_i[p]),
        .resp_valid_o   (r_valid[p]),
        .resp_src_o     (r_src[p]),
        .resp_hit_o     (r_hit[p]),
        .resp_miss_o    (r_miss[p]),
        .resp_nack_o    (r_nack[p]),
        .resp_err_o     (r_err[p]),
        .resp_mshr_o    (r_mshr[p]),
        .resp_bank_o    (r_bank[p])
    );

    // Lookup stage: outcome of the pipe in T+1. A request cancelled by its port (kill, a
    // register of the requester) is no lookup: no bank read, no MSHR, no prefetcher training.
    assign s1_valid_o[p] = pipe_s1_valid[p] && !s1_kill[p];
    assign s1_early_nack_o[p] = pipe_early_nack[p] || s1_conflict[p];
    assign s1_way_valid[p] = valid_i[s1_paddr_o[p][DcOffsetBits+:DcIndexBits]];
    // A walker retrying a line whose refill failed while it waited gets the error (a
    // walk's bus error becomes the access fault of the original access in the MMU).
    assign s1_ptw_o[p] = s1_valid_o[p] && s1_src_o[p] && !pf_s1_i[p];
    for (genvar m = 0; m < DcacheMshrs; m++) begin : gen_err_hit
      assign s1_err_hit[p][m] = s1_ptw_o[p] && !s1_early_nack_o[p] && ptw_err_q[m] &&
                                (ptw_err_line_q[m] == s1_paddr_o[p][PAddrWidth-1:DcOffsetBits]);
    end
    assign s1_err[p] = |s1_err_hit[p];
    assign s1_bank_busy[p] = ins_busy_i || st_bank_busy_i[s1_paddr_o[p][DcWordBits+:DcBankBits]];
    // A store answered at acceptance but not yet in the arrays: loads and walker reads of its
    // line are refused (prefetches need no data).
    always_comb begin
      s1_hz[p] = 1'b0;
      for (int k = 0; k < 3; k++) begin
        if (st_hz_valid_i[k] && (st_hz_line_i[k] == s1_paddr_o[p][PAddrWidth-1:DcOffsetBits])) begin
          s1_hz[p] = !pf_s1_i[p];
        end
      end
    end
    assign s1_read_o[p] = s1_valid_o[p] && !pf_s1_i[p] && s1_hit_o[p] && !s1_early_nack_o[p] &&
                        !s1_bank_busy[p] && !s1_hz[p];
    assign lk_valid_o[p] = s1_valid_o[p] && !s1_hit_o[p] && !s1_early_nack_o[p] && !ins_busy_i &&
                         !s1_err[p] && !s1_hz[p];
    assign lk_line_o[p] = s1_paddr_o[p][PAddrWidth-1:DcOffsetBits];
    assign s1_nack[p] = s1_early_nack_o[p] ||
                        (!s1_err[p] && ((s1_hit_o[p] && s1_bank_busy[p]) ||
                                        (!s1_hit_o[p] && ins_busy_i) || lk_full_i[p] || s1_hz[p]));
    assign r_data[p] = bank_rdata_i[r_bank[p]];
  end

  assign s1_kill[0] = s1_src_o[0] ? ptw_i.kill : ld0_i.kill;
  assign s1_kill[1] = s1_src_o[1] ? ptw_i.kill : ld1_i.kill;

  // Responses to the ports
  assign ld0_i.resp_valid = r_valid[0] && !r_src[0];
  assign ld0_i.resp_hit = r_hit[0];
  assign ld0_i.resp_miss = r_miss[0];
  assign ld0_i.resp_nack = r_nack[0];
  assign ld0_i.resp_err = r_err[0];
  assign ld0_i.resp_data = r_data[0];
  assign ld0_i.resp_mshr = r_mshr[0];
  assign ld1_i.resp_valid = r_valid[1] && !r_src[1];
  assign ld1_i.resp_hit = r_hit[1];
  assign ld1_i.resp_miss = r_miss[1];
  assign ld1_i.resp_nack = r_nack[1];
  assign ld1_i.resp_err = r_err[1];
  assign ld1_i.resp_data = r_data[1];
  assign ld1_i.resp_mshr = r_mshr[1];

  always_comb begin
    ptw_i.resp_valid = ptw_refused_q[1];
    ptw_i.resp_hit   = 1'b0;
    ptw_i.resp_miss  = 1'b0;
    ptw_i.resp_nack  = ptw_refused_q[1];
    ptw_i.resp_err   = 1'b0;
    ptw_i.resp_data  = r_data[1];
    ptw_i.resp_mshr  = r_mshr[1];
    for (int p = 0; p < P; p++) begin
      if (r_valid[p] && r_src[p] && !pf_resp_i[p]) begin
        ptw_i.resp_valid = 1'b1;
        ptw_i.resp_hit   = r_hit[p];
        ptw_i.resp_miss  = r_miss[p];
        ptw_i.resp_nack  = r_nack[p];
        ptw_i.resp_err   = r_err[p];
        ptw_i.resp_data  = r_data[p];
        ptw_i.resp_mshr  = r_mshr[p];
      end
    end
  end

  assign ld0_i.refill_valid = refill_valid_i;
  assign ld0_i.refill_mshr  = refill_mshr_i;
  assign ld0_i.refill_err   = refill_err_i;
  assign ld1_i.refill_valid = refill_valid_i;
  assign ld1_i.refill_mshr  = refill_mshr_i;
  assign ld1_i.refill_err   = refill_err_i;
  assign ptw_i.refill_valid = refill_valid_i;
  assign ptw_i.refill_mshr  = refill_mshr_i;
  assign ptw_i.refill_err   = refill_err_i;

  // Walker error records: a walker lookup that missed waits on its MSHR; when that refill
  // fails, the line is recorded for the walker's retry, which takes the error and clears it.
  // Walks are never abandoned (a stale walk still completes), so every record is consumed.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ptw_wait_q <= '0;
      ptw_err_q  <= '0;
    end else begin
      for (int m = 0; m < DcacheMshrs; m++) begin
        if (refill_valid_i && (refill_mshr_i == dc_mshr_id_t'(m))) begin
          ptw_wait_q[m] <= 1'b0;
          if (refill_err_i && ptw_wait_q[m]) begin
            ptw_err_q[m] <= 1'b1;
          end
        end
        for (int p = 0; p < P; p++) begin
          if (s1_ptw_o[p] && lk_valid_o[p] && lk_ok_i[p] && !s1_kill[p] &&
              (lk_mshr_i[p] == dc_mshr_id_t'(m))) begin
            ptw_wait_q[m] <= 1'b1;
          end
          if (s1_err_hit[p][m] && !s1_kill[p]) begin
            ptw_err_q[m] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < DcacheMshrs; m++) begin
      if (refill_valid_i && refill_err_i && (refill_mshr_i == dc_mshr_id_t'(m))) begin
        ptw_err_line_q[m] <= fill_line_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ptw_refused_q <= '0;
    end else begin
      ptw_refused_q <= {ptw_refused_q[0], ptw_refused};
    end
  end

  assign ptw_bus_err_o = ptw_i.resp_valid && ptw_i.resp_err;

endmodule
