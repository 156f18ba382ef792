// Unit bench of wh_dcache: random loads on both load ports and the walker port, and a random
// stream of stores, AMOs, LR/SC and device accesses on the store port, against a
// byte-accurate reference memory (tb_dcache_ref_pkg) and a bus model with random latency,
// out-of-order completion, back-pressure and error windows (tb_mem_slave). The footprint maps
// many lines onto a few sets, so victims, write-backs and refills of written-back lines are
// frequent. A reset in the middle of the traffic restarts the cache from empty. After the
// random phase every word the bench touched is loaded again and checked. Then: streaming
// loads at a 100-cycle latency (all at once, then as a load-queue window), back-to-back
// stores that hit (one a cycle required), a store stream over lines not in the cache, and
// directed cache-block operations (clean, flush, inval of a dirty line, zero without a read),
// and bursts of imprecise errors (write-back and lost-store errors released to meet in one
// cycle: every one counted, the oldest presented first). Cache-block operations are also
// part of the random store-port stream.
// Prints one PASS or FAIL line; a cycle watchdog ends a hung run.
module tb;
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import tb_dcache_ref_pkg::*;

  parameter int unsigned Seed = 7;
  parameter bit Prefetch = 1'b1;  // stream prefetcher; the bench is built with and without
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned Watchdog = 400000;
  // Streaming phase: StreamLines lines never touched before, at a 100-cycle bus latency
  localparam longint unsigned StreamBase = 64'h8040_0000;
  localparam int unsigned StreamLines = 512;
  // Windowed stream: the next StreamLines lines, at most WindowLoads loads in flight or waiting
  // per port, as the load queue bounds the demand stream of the core
  localparam longint unsigned WindowBase = StreamBase + longint'(StreamLines) * 64;
  localparam int unsigned WindowLoads = LqEntries / 2;
  localparam int unsigned NoLimit = 1 << 30;
  // Store bursts: lines never touched before
  localparam longint unsigned BurstBase = 64'h8060_0000;
  // Directed cache-block operations: lines no other phase touches
  localparam longint unsigned CboBase = 64'h8070_0000;

  logic clk;
  logic rst;

  wh_dc_load_if ld0 ();
  wh_dc_load_if ld1 ();
  wh_dc_load_if ptw ();
  wh_dc_store_if st ();
  wh_pte_update_if pte_upd ();  // the MMU bench drives A/D updates; idle here
  wh_dc_clean_if clean ();

  // The clean-done indication to the ROB pulses only with the store port's FENCE.I answer.
  always @(posedge clk) begin
    if (!rst && clean.done && !st.resp_valid) begin
      $fatal(1, "FAIL dcache: clean done without a store-port answer");
    end
  end
  wh_mem_if mem ();
  wh_perf_if perf ();
  wh_bus_err_if bus_err ();
  wh_ctrl_if ctrl ();

  // Loads and stores in M mode (AxPROT[0] set), every other control idle
  tb_ctrl_machine u_ctrl (.ctrl(ctrl));

  wh_dcache #(
      .PrefetchEnable(Prefetch)
  ) dut (
      .clk_i    (clk),
      .rst_i    (rst),
      .ld0_i    (ld0),
      .ld1_i    (ld1),
      .ptw_i    (ptw),
      .st_i     (st),
      .pte_upd_i(pte_upd),
      .clean_o  (clean),
      .mem_o    (mem),
      .bus_err_o(bus_err),
      .ctrl_i   (ctrl),
      .perf_o   (perf)
  );

  assign pte_upd.req_valid = 1'b0;
  // Committed stores waiting: the bench has none beyond its request
  assign st.req_pending = st.req_valid;
  assign pte_upd.req_paddr = '0;
  assign pte_upd.req_bits = '0;

  int unsigned mem_latency;  // 0: random bus latency; else fixed (streaming phase)
  logic hold_r;  // the bus model keeps R beats back
  logic hold_b;  // ... and B responses

  tb_mem_slave u_mem (
      .clk_i(clk),
      .rst_i(rst),
      .latency_i(mem_latency),
      .hold_r_i(hold_r),
      .hold_b_i(hold_b),
      .mem(mem)
  );

  logic                  enable;
  logic                  sweep;
  logic                  stream;
  logic                  windowed;
  longint unsigned       stream_base;
  int unsigned           sweep_limit;
  longint unsigned       stream_addr1;
  int unsigned           stream_idx   [2];
  longint unsigned       sweep_addr;
  logic            [2:0] sweep_take;
  logic            [2:0] idle;
  int unsigned           hits         [3];
  int unsigned           misses       [3];
  int unsigned           merges       [3];
  int unsigned           nacks        [3];
  int unsigned           errs         [3];

  tb_load_driver #(
      .Port(0),
      .KillPct(5),
      .IssuePct(60)
  ) u_drv0 (
      .clk_i(clk),
      .rst_i(rst),
      .port(ld0),
      .enable_i(enable),
      .sweep_i(sweep || (stream && (stream_idx[0] < StreamLines * 4))),
      .sweep_addr_i(sweep_addr),
      .sweep_limit_i(sweep_limit),
      .sweep_take_o(sweep_take[0]),
      .idle_o(idle[0]),
      .hits_o(hits[0]),
      .misses_o(misses[0]),
      .merges_o(merges[0]),
      .nacks_o(nacks[0]),
      .errs_o(errs[0])
  );
  tb_load_driver #(
      .Port(1),
      .KillPct(5),
      .IssuePct(60)
  ) u_drv1 (
      .clk_i(clk),
      .rst_i(rst),
      .port(ld1),
      .enable_i(enable),
      .sweep_i(stream && (stream_idx[1] < StreamLines * 4)),
      .sweep_addr_i(stream_addr1),
      .sweep_limit_i(sweep_limit),
      .sweep_take_o(sweep_take[1]),
      .idle_o(idle[1]),
      .hits_o(hits[1]),
      .misses_o(misses[1]),
      .merges_o(merges[1]),
      .nacks_o(nacks[1]),
      .errs_o(errs[1])
  );
  tb_load_driver #(
      .Port(2),
      .KillPct(0),
      .IssuePct(15)
  ) u_drv2 (
      .clk_i(clk),
      .rst_i(rst),
      .port(ptw),
      .enable_i(enable),
      .sweep_i(1'b0),
      .sweep_addr_i(64'd0),
      .sweep_limit_i(NoLimit),
      .sweep_take_o(sweep_take[2]),
      .idle_o(idle[2]),
      .hits_o(hits[2]),
      .misses_o(misses[2]),
      .merges_o(merges[2]),
      .nacks_o(nacks[2]),
      .errs_o(errs[2])
  );

  // ---------------------------------------------------------------------------------------
  // Store-port driver and its checks
  // ---------------------------------------------------------------------------------------
  typedef enum int {
    SD_IDLE,
    SD_REQ,
    SD_WAIT
  } sd_state_e;

  sd_state_e sd_state;
  int unsigned now;
  int unsigned sd_gap;
  int unsigned sd_start;
  longint unsigned sd_addr;
  op_e sd_op;
  mem_size_e sd_size;
  logic [63:0] sd_wdata;
  logic [7:0] sd_mask;
  logic sd_uncached;
  logic sd_priv;  // AxPROT[0] of the request
  // Directed store-port requests, taken before random ones
  op_e dq_op[$];
  longint unsigned dq_addr[$];
  logic [63:0] dq_wdata[$];
  int unsigned n_cbo[4];  // cache-block operations answered, by kind
  int unsigned n_cbo_hit = 0;  // ... that found their line in the arrays
  int unsigned n_cbo_mshr = 0;  // ... that found it in an MSHR
  int unsigned n_cbo_nc_zero;  // cbo.zero through an NC page
  longint unsigned dq_last_rdata;  // value of the last store-port load
  logic sd_lr_pending;  // an SC to the LR's address follows
  longint unsigned sd_lr_addr;
  bit resv_valid;
  longint unsigned resv_line;
  int unsigned n_store;
  int unsigned n_amo;
  int unsigned n_sc_ok;
  int unsigned n_sc_fail;
  int unsigned n_dev;
  int unsigned n_st_err;
  int unsigned n_st_err_store;  // cacheable stores answered with an error
  int unsigned n_bus_err[4];  // imprecise errors by kind
  int unsigned n_fast;  // stores answered at acceptance
  int unsigned n_err_stores;  // cacheable stores to the error window (their bytes are lost)
  // Store bursts: burst_left stores of 8 bytes, back to back, over burst_span words from
  // burst_base; burst_last is the cycle of the last acceptance
  int unsigned burst_left;
  int unsigned burst_idx;
  int unsigned burst_span;
  longint unsigned burst_base;
  int unsigned burst_last;

  // Imprecise errors: only of error-window lines, kinds store and write-back
  always @(posedge clk) begin
    if (rst) begin
      n_bus_err  = '{0, 0, 0, 0};
      n_wb_err_b = 0;
    end else if (bus_err.valid) begin
      if (!((bus_err.kind == BUS_ERR_STORE) && is_err(
              longint'(bus_err.addr)
          )) && !((bus_err.kind == BUS_ERR_WRITEBACK) && is_wb_err(
              longint'(bus_err.addr)
          ))) begin
        $fatal(1, "FAIL dcache: bus error %s at %h", bus_err.kind.name(), bus_err.addr);
      end
      n_bus_err[bus_err.kind]++;
    end
  end
  int unsigned     n_clean;
  longint unsigned touched      [$];
  int unsigned     ev_miss;
  int unsigned     ev_mshr_full;
  int unsigned     ev_conflict;
  int unsigned     ev_wb;

  function automatic logic [7:0] size_mask(mem_size_e size, longint unsigned a);
    unique case (size)
      MEM_B:   return 8'h01 << a[2:0];
      MEM_H:   return 8'h03 << a[2:0];
      MEM_W:   return 8'h0f << a[2:0];
      default: return 8'hff;
    endcase
  endfunction

  function automatic longint unsigned cache_addr(int unsigned pick);
    int unsigned sets = DcacheBytes / (DcacheWays * 64);
    if (pick < 4) begin
      return ErrMemLo + longint'($urandom_range(255));
    end else if (pick < 7) begin
      return WbErrLo + longint'($urandom_range(1023));
    end else if (pick < 15) begin
      return 64'h8000_0000 + longint'($urandom_range(65535));
    end
    return 64'h8000_0000 + longint'($urandom_range(
        DcacheWays + DcacheWays / 2 - 1
    ) * sets * 64) + longint'($urandom_range(
        3
    ) * 64) + longint'($urandom_range(
        63
    ));
  endfunction

  // Choose the next store-port request
  task automatic pick_request();
    int unsigned     kind = $urandom_range(99);
    longint unsigned a;
    bit              cbo = ($urandom_range(99) < 8);
    sd_uncached = 1'b0;
    sd_wdata    = {$urandom(), $urandom()};
    sd_priv     = ($urandom_range(3) != 0);
    if (dq_op.size() > 0) begin
      sd_op    = dq_op.pop_front();
      a        = dq_addr.pop_front();
      sd_wdata = dq_wdata.pop_front();
      sd_size  = MEM_D;
    end else if (sd_lr_pending) begin
      sd_op         = OP_SC;
      a             = ($urandom_range(99) < 85) ? sd_lr_addr : cache_addr($urandom_range(99));
      sd_size       = ($urandom_range(1) != 0) ? MEM_D : MEM_W;
      sd_lr_pending = 1'b0;
    end else if (cbo) begin
      // A cache-block operation at any byte of a line outside the refill-error window
      op_e cbo_ops[4] = '{OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL, OP_CBO_ZERO};
      sd_op       = cbo_ops[$urandom_range(3)];
      a           = cache_addr($urandom_range(4, 99));
      sd_size     = MEM_D;
      // Through a page of Svpbmt type NC or IO (req_uncached): the same operation, and the
      // zeros of cbo.zero in memory
      sd_uncached = ($urandom_range(3) == 0);
    end else if (kind < 55) begin
      sd_op   = OP_STORE;
      a       = cache_addr($urandom_range(99));
      sd_size = mem_size_e'($urandom_range(3));
    end else if (kind < 67) begin
      op_e amo_ops[9] = '{
          OP_AMOSWAP,
          OP_AMOADD,
          OP_AMOXOR,
          OP_AMOAND,
          OP_AMOOR,
          OP_AMOMIN,
          OP_AMOMAX,
          OP_AMOMINU,
          OP_AMOMAXU
      };
      sd_op   = amo_ops[$urandom_range(8)];
      a       = cache_addr($urandom_range(99));
      sd_size = ($urandom_range(1) != 0) ? MEM_D : MEM_W;
    end else if (kind < 77) begin
      sd_op         = OP_LR;
      a             = cache_addr($urandom_range(99));
      sd_size       = ($urandom_range(1) != 0) ? MEM_D : MEM_W;
      sd_lr_pending = 1'b1;
    end else if (kind < 80) begin
      sd_op   = OP_SC;
      a       = cache_addr($urandom_range(99));
      sd_size = MEM_D;
    end else if (kind < 90) begin
      sd_op = OP_STORE;
      sd_uncached = 1'b1;
      a = (($urandom_range(9) == 0) ? ErrDevLo : 64'h1000_1000) + longint'($urandom_range(127));
      sd_size = mem_size_e'($urandom_range(3));
    end else if (kind < 98) begin
      sd_op = OP_LOAD;
      sd_uncached = 1'b1;
      a = (($urandom_range(9) == 0) ? ErrDevLo : 64'h1000_1000) + longint'($urandom_range(127));
      sd_size = mem_size_e'($urandom_range(3));
    end else begin
      // FENCE.I: every dirty line is written back
      sd_op   = OP_FENCE_I;
      a       = 64'h8000_0000;
      sd_size = MEM_D;
    end
    // Natural alignment; a cache-block operation takes any address of its line
    if (!op_is_cbo(sd_op)) begin
      a = (a >> sd_size) << sd_size;
    end
    if (sd_op == OP_LR) begin
      sd_lr_addr = a;
    end
    sd_addr = a;
    sd_mask = op_is_cbo(sd_op) ? 8'hff : size_mask(sd_size, a);
  endtask

  // Present the next request on the store port (a burst store while a burst runs)
  task automatic present_request();
    if (burst_left > 0) begin
      sd_op       = OP_STORE;
      sd_uncached = 1'b0;
      sd_size     = MEM_D;
      sd_addr     = burst_base + 64'(burst_idx % burst_span) * 8;
      sd_mask     = 8'hff;
      sd_wdata    = {$urandom(), $urandom()};
      sd_priv     = 1'b1;
      burst_idx <= burst_idx + 1;
    end else begin
      pick_request();
    end
    if ($test$plusargs("trace")) begin
      $display("[%0d] store port %s %h presented", now, sd_op.name(), sd_addr);
    end
    st.req_valid <= 1'b1;
    st.req_op <= sd_op;
    st.req_uncached <= sd_uncached;
    st.req_priv <= sd_priv;
    st.req_paddr <= paddr_t'(sd_addr);
    st.req_size <= sd_size;
    sd_wdata = (sd_size == MEM_D) ? sd_wdata :
               ((sd_size == MEM_W) ? {2{sd_wdata[31:0]}} :
               ((sd_size == MEM_H) ? {4{sd_wdata[15:0]}} : {8{sd_wdata[7:0]}}));
    st.req_wdata <= sd_wdata;
    st.req_mask <= sd_mask;
    sd_state <= SD_REQ;
  endtask

  // Check a response observed for cycle r
  task automatic check_response(int unsigned r);
    longint unsigned w = sd_addr >> 3;
    longint unsigned line = sd_addr >> 6;
    logic [63:0] old = word_now(w);
    logic [63:0] expect_mask_bits;
    bit err_expected = is_err(sd_addr);
    if ($test$plusargs("trace")) begin
      $display("[%0d] store port %s %h answered, accepted %0d", r, sd_op.name(), sd_addr, sd_start);
    end
    for (int i = 0; i < 8; i++) begin
      expect_mask_bits[8*i+:8] = {8{sd_mask[i]}};
    end
    if ((sd_op == OP_SC) && !(resv_valid && (resv_line == line))) begin
      // An SC without a reservation fails without any access
      err_expected = 1'b0;
    end
    if (sd_uncached && (sd_op != OP_LOAD) && (sd_op != OP_STORE) && !op_is_cbo(sd_op)) begin
      err_expected = 1'b1;
    end
    if ((sd_op == OP_STORE) && !sd_uncached) begin
      // Answered at acceptance; a failed refill loses the bytes (an imprecise error), and
      // every later access to the error window fails too.
      err_expected = 1'b0;
      if (is_err(sd_addr)) begin
        n_err_stores++;
        return;
      end
    end
    if (st.resp_err != err_expected) begin
      $fatal(1, "FAIL dcache: store port %s %h err %0d expected %0d", sd_op.name(), sd_addr,
             st.resp_err, err_expected);
    end
    if (st.resp_err) begin
      n_st_err++;
      // A cacheable store whose line could not be refilled is also an imprecise error
      return;
    end
    unique case (sd_op)
      OP_CBO_CLEAN, OP_CBO_FLUSH: begin
        // Every byte of the line is in the bus memory; the values are unchanged
        for (int k = 0; k < 8; k++) begin
          longint unsigned wk = line * 8 + longint'(k);
          if (word_now(wk) != bus_word(wk)) begin
            $fatal(1, "FAIL dcache: after %s %h the bus memory at %h holds %h, expected %h",
                   sd_op.name(), sd_addr, wk * 8, bus_word(wk), word_now(wk));
          end
        end
        if ((sd_op == OP_CBO_FLUSH) && resv_valid && (resv_line == line)) begin
          resv_valid = 1'b0;
        end
        n_cbo[(sd_op==OP_CBO_CLEAN)?0 : 1]++;
        return;
      end
      OP_CBO_INVAL, OP_CBO_ZERO: begin
        // Recorded at acceptance (a load may see the old or the new value from then on): the
        // line's bus-memory value (its dirty data dropped) or zeros
        for (int k = 0; k < 8; k++) begin
          longint unsigned wk = line * 8 + longint'(k);
          write_done(wk, r, (sd_op == OP_CBO_ZERO) ? 64'd0 : bus_word(wk));
          touched.push_back(wk);
          if ((sd_op == OP_CBO_ZERO) && sd_uncached && (bus_word(wk) != 0)) begin
            $fatal(1, "FAIL dcache: cbo.zero %h through an NC page left %h in memory at %h",
                   sd_addr, bus_word(wk), wk * 8);
          end
        end
        if ((sd_op == OP_CBO_ZERO) && sd_uncached) begin
          n_cbo_nc_zero++;
        end
        if (resv_valid && (resv_line == line)) begin
          resv_valid = 1'b0;
        end
        n_cbo[(sd_op==OP_CBO_INVAL)?2 : 3]++;
        return;
      end
      OP_FENCE_I: begin
        if (!clean.done) begin
          $fatal(1, "FAIL dcache: FENCE.I answered without the clean-done indication");
        end
        // No dirty line is left: the bus memory holds every value written
        foreach (hist[k]) begin
          if ((hist[k].size() > 0) && (word_now(k) != bus_word(k))) begin
            $fatal(1, "FAIL dcache: after FENCE.I the bus memory at %h holds %h, expected %h",
                   k * 8, bus_word(k), word_now(k));
          end
        end
        n_clean++;
        return;
      end
      OP_STORE: begin
        write(w, r, sd_wdata, sd_mask);
        if (!sd_uncached && resv_valid && (resv_line == line)) begin
          resv_valid = 1'b0;
        end
        if (sd_uncached) begin
          n_dev++;
        end else begin
          n_store++;
        end
      end
      OP_LOAD: begin
        dq_last_rdata = st.resp_rdata;
        if ((st.resp_rdata & expect_mask_bits) != (old & expect_mask_bits)) begin
          $fatal(1, "FAIL dcache: device load %h got %h expected %h", sd_addr, st.resp_rdata, old);
        end
        n_dev++;
      end
      OP_LR: begin
        if (st.resp_rdata != old) begin
          $fatal(1, "FAIL dcache: LR %h got %h expected %h", sd_addr, st.resp_rdata, old);
        end
        resv_valid = 1'b1;
        resv_line  = line;
      end
      OP_SC: begin
        if (st.resp_rdata == 64'd0) begin
          if (!(resv_valid && (resv_line == line))) begin
            $fatal(1, "FAIL dcache: SC %h succeeded without a reservation", sd_addr);
          end
          write(w, r, sd_wdata, sd_mask);
          n_sc_ok++;
        end else if (st.resp_rdata == 64'd1) begin
          n_sc_fail++;
        end else begin
          $fatal(1, "FAIL dcache: SC result %h", st.resp_rdata);
        end
        resv_valid = 1'b0;
      end
      default: begin
        if (st.resp_rdata != old) begin
          $fatal(1, "FAIL dcache: %s %h old value %h expected %h", sd_op.name(), sd_addr,
                 st.resp_rdata, old);
        end
        write(w, r, tb_amo_ref_pkg::amo_ref(sd_op, sd_size, sd_addr[2], old, sd_wdata), sd_mask);
        if (resv_valid && (resv_line == line)) begin
          resv_valid = 1'b0;
        end
        n_amo++;
      end
    endcase
    if (!sd_uncached) begin
      touched.push_back(w);
    end
  endtask

  always_ff @(posedge clk) begin
    if (rst) begin
      sd_state     <= SD_IDLE;
      st.req_valid <= 1'b0;
      now          <= 0;
      sd_gap       <= 0;
      sd_lr_pending = 1'b0;
      resv_valid    = 1'b0;
      n_store        <= 0;
      n_amo          <= 0;
      n_sc_ok        <= 0;
      n_sc_fail      <= 0;
      n_dev          <= 0;
      n_st_err       <= 0;
      n_st_err_store <= 0;
      n_clean        <= 0;
      n_cbo          <= '{0, 0, 0, 0};
      n_cbo_nc_zero  <= 0;
      n_fast         <= 0;
      n_err_stores   <= 0;
      burst_left     <= 0;
      burst_idx      <= 0;
    end else begin
      now <= now + 1;
      unique case (sd_state)
        SD_IDLE: begin
          if (st.resp_valid) begin
            $fatal(1, "FAIL dcache: store port response without a request");
          end
          if ((enable || sd_lr_pending || (burst_left > 0) || (dq_op.size() > 0)) &&
              (sd_gap == 0)) begin
            present_request();
          end else if (sd_gap > 0) begin
            sd_gap <= sd_gap - 1;
          end
        end
        SD_REQ: begin
          if (st.req_ready) begin
            sd_start <= now;
            if (st.resp_valid) begin
              // A cacheable store is answered in the cycle of its acceptance.
              if ((sd_op != OP_STORE) || sd_uncached) begin
                $fatal(1, "FAIL dcache: %s answered in the cycle of acceptance", sd_op.name());
              end
              check_response(now);
              n_fast++;
              if (burst_left > 0) begin
                burst_left <= burst_left - 1;
                burst_last <= now;
              end
              if (((burst_left > 1) || (enable && ($urandom_range(
                      1
                  ) == 0))) && !sd_lr_pending) begin
                present_request();
              end else begin
                st.req_valid <= 1'b0;
                sd_state <= SD_IDLE;
                sd_gap <= (burst_left > 1) ? 0 : (($urandom_range(3) == 0) ? $urandom_range(6) : 0);
              end
            end else begin
              if ((sd_op == OP_STORE) && !sd_uncached) begin
                $fatal(1, "FAIL dcache: cacheable store %h not answered at acceptance", sd_addr);
              end
              if ((sd_op == OP_CBO_ZERO) || (sd_op == OP_CBO_INVAL)) begin
                for (int k = 0; k < 8; k++) begin
                  automatic longint unsigned wk = (sd_addr >> 6) * 8 + longint'(k);
                  write_pending(wk, now, (sd_op == OP_CBO_ZERO) ? 64'd0 : bus_word(wk));
                end
              end
              st.req_valid <= 1'b0;
              sd_state     <= SD_WAIT;
            end
          end else if (st.resp_valid) begin
            $fatal(1, "FAIL dcache: store port response before acceptance");
          end
        end
        SD_WAIT: begin
          if (st.resp_valid) begin
            check_response(now);
            sd_state <= SD_IDLE;
            sd_gap   <= ($urandom_range(3) == 0) ? $urandom_range(6) : 0;
          end else if (now - sd_start > 20000) begin
            $fatal(1, "FAIL dcache: store port request %s %h never answered", sd_op.name(),
                   sd_addr);
          end
        end
        default: sd_state <= SD_IDLE;
      endcase
    end
  end

  // Device accesses carry the privilege of their request (AxPROT[0])
  always @(posedge clk) begin
    if (!rst && mem.ar_valid && mem.ar_ready && !mem.ar_cacheable && (mem.ar_priv != sd_priv)) begin
      $fatal(1, "FAIL dcache: device read %h priv %0b, request %0b", mem.ar_addr, mem.ar_priv,
             sd_priv);
    end
    if (!rst && mem.aw_valid && mem.aw_ready && !mem.aw_cacheable && (mem.aw_priv != sd_priv)) begin
      $fatal(1, "FAIL dcache: device write %h priv %0b, request %0b", mem.aw_addr, mem.aw_priv,
             sd_priv);
    end
  end

  // Refill lines read, for the directed checks; cache-block lookups that found their line in
  // the arrays, or (clean, flush, inval) in an MSHR
  longint unsigned ar_lines[$];
  always @(posedge clk) begin
    if (!rst && mem.ar_valid && mem.ar_ready && mem.ar_cacheable) begin
      ar_lines.push_back(longint'(mem.ar_addr) >> 6);
    end
    if (!rst && dut.u_store.s_lookup && op_is_cbo(dut.u_store.u_serial.op_q)) begin
      if (dut.u_store.hit) begin
        n_cbo_hit++;
      end else if (dut.u_store.lk_ok_i && (dut.u_store.u_serial.op_q != OP_CBO_ZERO)) begin
        n_cbo_mshr++;
      end
    end
  end

  function automatic bit line_read(longint unsigned line);
    foreach (ar_lines[i]) begin
      if (ar_lines[i] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Event counts
  always_ff @(posedge clk) begin
    if (rst) begin
      ev_miss      <= 0;
      ev_mshr_full <= 0;
      ev_conflict  <= 0;
      ev_wb        <= 0;
    end else begin
      ev_miss      <= ev_miss + perf.inc[EV_DCACHE_MISS];
      ev_mshr_full <= ev_mshr_full + perf.inc[EV_MSHR_FULL];
      ev_conflict  <= ev_conflict + perf.inc[EV_BANK_CONFLICT];
      ev_wb        <= ev_wb + perf.inc[EV_WRITEBACK];
    end
  end

  // Imprecise errors meeting in one cycle: write-back B errors that the bus model held back,
  // and failed refills of MSHRs holding store bytes, released ErrTrialSkew cycles apart.
  // Every error must be counted (presented on bus_err_o, or counted in EV_BUS_ERROR), and the
  // first one presented must be the oldest.
  localparam longint unsigned EvictBase = 64'h8090_0000;  // lines that evict the dirty ones
  localparam int unsigned ErrWbLines = DcacheWbEntries;  // write-backs answered with SLVERR
  localparam int unsigned ErrStLines = (DcacheMshrs < 4) ? DcacheMshrs : 4;  // stores lost
  localparam int unsigned ErrTrials = 84;
  int unsigned ev_bus_err;  // EV_BUS_ERROR of the data cache
  logic trial_on;
  bit trial_seen_b;
  int unsigned trial_first_b;  // cycle of the trial's first B error
  longint unsigned trial_first_b_line;
  bit trial_seen_err;
  int unsigned trial_first_err;  // cycle of the trial's first error presented
  bus_err_kind_e trial_first_kind;
  longint unsigned trial_first_addr;
  longint unsigned aw_line_by_tag[16];

  always_ff @(posedge clk) begin
    if (rst) begin
      ev_bus_err <= 0;
    end else begin
      ev_bus_err <= ev_bus_err + perf.inc[EV_BUS_ERROR];
    end
  end

  always @(posedge clk) begin
    if (!rst && mem.aw_valid && mem.aw_ready) begin
      aw_line_by_tag[mem.aw_tag] = longint'(mem.aw_addr) >> 6;
    end
    if (!rst && trial_on) begin
      if (mem.b_valid && mem.b_err && !trial_seen_b) begin
        trial_seen_b       = 1'b1;
        trial_first_b      = now;
        trial_first_b_line = aw_line_by_tag[mem.b_tag];
      end
      if (bus_err.valid && !trial_seen_err) begin
        trial_seen_err   = 1'b1;
        trial_first_err  = now;
        trial_first_kind = bus_err.kind;
        trial_first_addr = longint'(bus_err.addr);
      end
    end
  end

  // Sweep address
  int unsigned sweep_idx;
  always_ff @(posedge clk) begin
    if (rst) begin
      sweep_idx <= 0;
    end else if (sweep_take[0]) begin
      sweep_idx <= sweep_idx + 1;
    end
  end
  always_comb begin
    stream_base = windowed ? WindowBase : StreamBase;
    sweep_limit = windowed ? WindowLoads : NoLimit;
    sweep_addr  = (sweep_idx < touched.size()) ? (touched[sweep_idx] << 3) : 64'h8000_0000;
    if (stream) begin
      sweep_addr = stream_base + longint'(stream_idx[0] * 16);
    end
    stream_addr1 = stream_base + longint'(stream_idx[1] * 16) + 8;
  end

  // Streaming addresses: port 0 loads the even 8-byte words, port 1 the odd ones
  always_ff @(posedge clk) begin
    if (rst || !stream) begin
      stream_idx[0] <= 0;
      stream_idx[1] <= 0;
    end else begin
      if (stream && sweep_take[0]) begin
        stream_idx[0] <= stream_idx[0] + 1;
      end
      if (stream && sweep_take[1]) begin
        stream_idx[1] <= stream_idx[1] + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // One streaming phase: both ports load every word of StreamLines lines from stream_base;
  // the cycles until the last load has completed.
  task automatic stream_phase(output int unsigned cycles);
    int unsigned t = 0;
    stream <= 1'b1;
    while ((stream_idx[0] < StreamLines * 4) || (stream_idx[1] < StreamLines * 4)) begin
      @(posedge clk);
      t++;
      if (t > 400 * StreamLines) begin
        $fatal(1, "FAIL dcache: streaming did not finish");
      end
    end
    stream <= 1'b0;
    while (!(&idle)) begin
      @(posedge clk);
      t++;
    end
    cycles = t;
  endtask

  // A burst of n back-to-back 8-byte stores over span words from base; the cycles from its
  // first to its last acceptance, then waits until the cache is idle.
  task automatic store_burst(longint unsigned base, int unsigned span, int unsigned n,
                             output int unsigned cycles);
    int unsigned t0;
    int unsigned t = 0;
    burst_base <= base;
    burst_span <= span;
    burst_idx  <= 0;
    burst_left <= n;
    @(posedge clk);
    t0 = now;
    while (burst_left > 0) begin
      @(posedge clk);
      t++;
      if (t > 400 * n) begin
        $fatal(1, "FAIL dcache: store burst did not finish");
      end
    end
    cycles = burst_last - t0 + 1;
    while ((sd_state != SD_IDLE) || dut.u_store.busy_o || dut.u_mshr.st_pend_o) begin
      @(posedge clk);
    end
  endtask

  task automatic dq_push(op_e op, longint unsigned a, logic [63:0] d);
    dq_op.push_back(op);
    dq_addr.push_back(a);
    dq_wdata.push_back(d);
  endtask

  // Run the directed requests queued and wait until the cache holds no store bytes
  task automatic dq_run();
    int unsigned t = 0;
    @(posedge clk);
    while ((dq_op.size() > 0) || (sd_state != SD_IDLE) || dut.u_store.busy_o ||
           dut.u_mshr.st_pend_o) begin
      @(posedge clk);
      t++;
      if (t > 20000) begin
        $fatal(1, "FAIL dcache: directed requests did not finish");
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Directed cache-block operations, checked against the values the stimulus wrote
  task automatic cbo_directed();
    longint unsigned a = CboBase + 8;
    longint unsigned b = CboBase + 64 * 3;
    logic [63:0] d1 = 64'h1111_2222_3333_4444;
    logic [63:0] d2 = 64'h5555_6666_7777_8888;
    logic [63:0] d3 = 64'h9999_aaaa_bbbb_cccc;
    int unsigned reads;
    // cbo.clean of a dirty line: memory has the data, the line stays (no refill after it)
    dq_push(OP_STORE, a, d1);
    dq_run();
    dq_push(OP_CBO_CLEAN, a + 5, '0);
    dq_run();
    if (bus_word(a >> 3) != d1) begin
      $fatal(1, "FAIL dcache: cbo.clean left %h in memory, expected %h", bus_word(a >> 3), d1);
    end
    reads = ar_lines.size();
    dq_push(OP_LOAD, a, '0);
    dq_run();
    if ((dq_last_rdata != d1) || (ar_lines.size() != reads)) begin
      $fatal(1, "FAIL dcache: after cbo.clean a load read %h (%0d refills), expected %h, none",
             dq_last_rdata, ar_lines.size() - reads, d1);
    end
    // cbo.flush of a dirty line: memory has the data, the line is gone (the load refills it)
    dq_push(OP_STORE, a, d2);
    dq_push(OP_CBO_FLUSH, a - 8, '0);
    dq_run();
    if (bus_word(a >> 3) != d2) begin
      $fatal(1, "FAIL dcache: cbo.flush left %h in memory, expected %h", bus_word(a >> 3), d2);
    end
    reads = ar_lines.size();
    dq_push(OP_LOAD, a, '0);
    dq_run();
    if ((dq_last_rdata != d2) || (ar_lines.size() == reads)) begin
      $fatal(1, "FAIL dcache: after cbo.flush a load read %h without a refill, expected %h",
             dq_last_rdata, d2);
    end
    // cbo.inval of a dirty line: its data is dropped, a load reads memory's value
    dq_push(OP_STORE, a, d3);
    dq_push(OP_CBO_INVAL, a + 50, '0);
    dq_push(OP_LOAD, a, '0);
    dq_run();
    if ((dq_last_rdata != d2) || (bus_word(a >> 3) != d2)) begin
      $fatal(1, "FAIL dcache: after cbo.inval a load read %h (memory %h), expected %h",
             dq_last_rdata, bus_word(a >> 3), d2);
    end
    // cbo.zero of a line not in the cache: allocated without a read, zeros everywhere
    dq_push(OP_CBO_ZERO, b + 37, '0);
    dq_push(OP_LOAD, b, '0);
    dq_run();
    if ((dq_last_rdata != 0) || line_read(b >> 6)) begin
      $fatal(1, "FAIL dcache: after cbo.zero a load read %h (line read: %0b)", dq_last_rdata,
             line_read(b >> 6));
    end
    dq_push(OP_LOAD, b + 56, '0);
    dq_push(OP_CBO_FLUSH, b, '0);
    dq_run();
    for (int k = 0; k < 8; k++) begin
      if ((bus_word((b >> 3) + longint'(k)) != 0) || line_read(b >> 6)) begin
        $fatal(1, "FAIL dcache: cbo.zero then cbo.flush left %h at %h", bus_word(
               (b >> 3) + longint'(k)), b + longint'(8 * k));
      end
    end
  endtask

  // Issue the directed requests queued; the MSHRs may still hold store bytes
  task automatic dq_issue();
    int unsigned t = 0;
    @(posedge clk);
    while ((dq_op.size() > 0) || (sd_state != SD_IDLE) || dut.u_store.busy_o) begin
      @(posedge clk);
      t++;
      if (t > 20000) begin
        $fatal(1, "FAIL dcache: directed requests did not finish");
      end
    end
  endtask

  // One trial: ErrWbLines dirty lines of the write-error window written back with their B
  // responses held, ErrStLines stores to lines of the refill-error window with their R beats
  // held, then R released skew cycles before B (after, if skew is negative). Returns the
  // errors presented and the ones counted only in EV_BUS_ERROR.
  task automatic err_burst_trial(int skew, int unsigned trial, output int unsigned presented,
                                 output int unsigned counted);
    int unsigned st0 = n_bus_err[BUS_ERR_STORE];
    int unsigned wb0 = n_bus_err[BUS_ERR_WRITEBACK];
    int unsigned ev0 = ev_bus_err;
    int unsigned d_st;
    int unsigned d_wb;
    int unsigned t = 0;
    // Every line clean first, so that only the write-error lines are written back below
    dq_push(OP_FENCE_I, 64'h8000_0000, '0);
    dq_run();
    for (int k = 0; k < ErrWbLines; k++) begin
      dq_push(OP_STORE, WbErrLo + longint'(k * 64), {$urandom(), $urandom()});
    end
    dq_run();
    // Each write-error line is in its own set: lines of that set evict it
    hold_b <= 1'b1;
    for (int k = 0; k < ErrWbLines; k++) begin
      for (int j = 0; j < 2 * DcacheWays; j++) begin
        dq_push(OP_LOAD,
                EvictBase + longint'(trial) * 64'h4_0000 + longint'(j * 4096) + longint'(k * 64),
                '0);
      end
    end
    dq_issue();
    repeat (20) @(posedge clk);
    hold_r <= 1'b1;
    for (int i = 0; i < ErrStLines; i++) begin
      dq_push(OP_STORE, ErrMemLo + longint'(i * 64) + 8, {$urandom(), $urandom()});
    end
    dq_issue();
    // The store-allocated MSHRs send their reads after their hold (32 cycles)
    repeat (80) @(posedge clk);
    trial_seen_b   = 1'b0;
    trial_seen_err = 1'b0;
    trial_on       = 1'b1;
    if (skew >= 0) begin
      hold_r <= 1'b0;
      repeat (skew) @(posedge clk);
      hold_b <= 1'b0;
    end else begin
      hold_b <= 1'b0;
      repeat (-skew) @(posedge clk);
      hold_r <= 1'b0;
    end
    while (dut.u_mshr.st_pend_o || (|dut.u_wbb.busy_o)) begin
      @(posedge clk);
      t++;
      if (t > 20000) begin
        $fatal(1, "FAIL dcache: the errors of trial %0d did not complete", trial);
      end
    end
    repeat (10) @(posedge clk);
    trial_on  = 1'b0;
    d_st      = n_bus_err[BUS_ERR_STORE] - st0;
    d_wb      = n_bus_err[BUS_ERR_WRITEBACK] - wb0;
    presented = d_st + d_wb;
    counted   = ev_bus_err - ev0;
    if ((d_st > ErrStLines) || (d_wb > ErrWbLines) ||
        (presented + counted != ErrStLines + ErrWbLines)) begin
      $fatal(1, "FAIL dcache: trial %0d: %0d store, %0d write-back errors, %0d counted", trial,
             d_st, d_wb, counted);
    end
    if (!trial_seen_b || !trial_seen_err || (trial_first_err > trial_first_b) ||
        ((trial_first_kind == BUS_ERR_WRITEBACK) &&
         ((trial_first_addr >> 6) != trial_first_b_line))) begin
      $fatal(1, "FAIL dcache: trial %0d: first error %s %h in cycle %0d, first B error %h in %0d",
             trial, trial_first_kind.name(), trial_first_addr, trial_first_err,
             trial_first_b_line << 6, trial_first_b);
    end
  endtask

  // Trials over a range of skews; at least one must bring three errors into one cycle (fewer
  // presented than given) where the write-back buffer has room for three B errors at once.
  task automatic err_burst();
    int unsigned presented;
    int unsigned counted;
    int unsigned total_counted = 0;
    int unsigned short_trials = 0;
    mem_latency = 10;
    for (int unsigned n = 0; n < ErrTrials; n++) begin
      err_burst_trial(int'(n % 28) - 2, n, presented, counted);
      total_counted += counted;
      if (presented < ErrStLines + ErrWbLines) begin
        short_trials++;
      end
    end
    mem_latency = 0;
    $display("dcache error bursts: %0d trials of %0d store and %0d write-back errors, %0d %s %0d",
             ErrTrials, ErrStLines, ErrWbLines, short_trials,
             "with errors counted but not presented, in all", total_counted);
    if ((DcacheWbEntries >= 3) && (short_trials == 0)) begin
      $fatal(1, "FAIL dcache: no error burst brought three errors into one cycle");
    end
  endtask

  int unsigned burst_cycles;
  int unsigned sstream_cycles;
  int unsigned stream_cycles;
  int unsigned window_cycles;
  int unsigned pf_issued;
  int unsigned pf_useful;

  initial begin
    int unsigned t;
    void'($urandom(Seed));
    rst    = 1'b1;
    enable = 1'b0;
    sweep  = 1'b0;
    stream = 1'b0;
    windowed = 1'b0;
    mem_latency = 0;
    hold_r = 1'b0;
    hold_b = 1'b0;
    trial_on = 1'b0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    enable <= 1'b1;
    // Reset under traffic half way: the cache loses its dirty lines, the bench's memory falls
    // back to the bus memory.
    repeat (RandomCycles / 2) @(posedge clk);
    rst <= 1'b1;
    @(posedge clk);
    reset_history();
    repeat (2) @(posedge clk);
    rst <= 1'b0;
    repeat (RandomCycles / 2) @(posedge clk);
    enable <= 1'b0;
    t = 0;
    while (!((&idle) && (sd_state == SD_IDLE) && !sd_lr_pending)) begin
      @(posedge clk);
      t++;
      if (t > 20000) begin
        $fatal(1, "FAIL dcache: traffic did not drain (idle %b store %0d)", idle, sd_state);
      end
    end
    sweep <= 1'b1;
    t = 0;
    while (sweep_idx < touched.size()) begin
      @(posedge clk);
      t++;
      if (t > 40 * (touched.size() + 100)) begin
        $fatal(1, "FAIL dcache: sweep did not finish");
      end
    end
    sweep <= 1'b0;
    repeat (20) @(posedge clk);
    while (!(&idle)) begin
      @(posedge clk);
    end
    // Streaming misses at a 100-cycle bus latency
    mem_latency = 100;
    repeat (5) @(posedge clk);
    stream_phase(stream_cycles);
    // Windowed stream: the load-queue bound leaves the prefetcher to keep the MSHRs busy
    windowed = 1'b1;
    repeat (5) @(posedge clk);
    pf_issued = dut.u_prefetch.issued_count_q;
    pf_useful = dut.u_prefetch.useful_count_q;
    stream_phase(window_cycles);
    pf_issued = dut.u_prefetch.issued_count_q - pf_issued;
    pf_useful = dut.u_prefetch.useful_count_q - pf_useful;
    windowed  = 1'b0;
    // Stores that hit: warm 8 lines, then 512 stores over them, one a cycle
    store_burst(BurstBase, 64, 64, burst_cycles);
    // The timed burst starts with no refill in flight (a line the prefetcher asked for at the
    // end of the windowed stream would be installed during it)
    while ((|dut.u_mshr.live) || dut.u_mshr.pend_valid_q) begin
      @(posedge clk);
    end
    store_burst(BurstBase, 64, 512, burst_cycles);
    if (burst_cycles > 512 + 2) begin
      $fatal(1, "FAIL dcache: 512 stores that hit took %0d cycles", burst_cycles);
    end
    // Store stream over lines not in the cache (every 8-byte word), 100-cycle memory
    store_burst(WindowBase + longint'(StreamLines) * 64, StreamLines * 8, StreamLines * 8,
                sstream_cycles);
    mem_latency = 0;
    cbo_directed();
    $write("dcache %0d ways %0d KiB: loads hit %0d/%0d/%0d miss %0d merge %0d nack %0d", DcacheWays,
           DcacheBytes / 1024, hits[0], hits[1], hits[2], misses[0] + misses[1] + misses[2],
           merges[0] + merges[1] + merges[2], nacks[0] + nacks[1] + nacks[2]);
    $write(" fence.i %0d; cbo clean %0d flush %0d inval %0d zero %0d", n_clean, n_cbo[0], n_cbo[1],
           n_cbo[2], n_cbo[3]);
    $write(" (line present %0d, in an MSHR %0d, zero through NC %0d);", n_cbo_hit, n_cbo_mshr,
           n_cbo_nc_zero);
    $write(" err %0d; stores %0d amo %0d sc %0d/%0d dev %0d err %0d;", errs[0] + errs[1] + errs[2],
           n_store, n_amo, n_sc_ok, n_sc_fail, n_dev, n_st_err);
    $display(" writebacks %0d conflicts %0d mshr-full cycles %0d; swept %0d words", ev_wb,
             ev_conflict, ev_mshr_full, touched.size());
    $display("dcache imprecise errors: store %0d (stores to the error window %0d), write-back %0d",
             n_bus_err[BUS_ERR_STORE], n_err_stores, n_bus_err[BUS_ERR_WRITEBACK]);
    // A write-back error that meets two others is counted in EV_BUS_ERROR, not presented;
    // the walker's errors are the other events
    if ((n_bus_err[BUS_ERR_WRITEBACK] + (ev_bus_err - errs[2]) != n_wb_err_b) ||
        (n_wb_err_b == 0)) begin
      $fatal(1, "FAIL dcache: %0d write-back bus errors reported (%0d counted) for %0d %s",
             n_bus_err[BUS_ERR_WRITEBACK], ev_bus_err - errs[2], n_wb_err_b, "error responses");
    end
    // One imprecise error per failed refill that held store bytes: at least one, at most one
    // per store to the error window
    if ((n_err_stores > 0) &&
        ((n_bus_err[BUS_ERR_STORE] == 0) || (n_bus_err[BUS_ERR_STORE] > n_err_stores))) begin
      $fatal(1, "FAIL dcache: %0d store bus errors reported for %0d stores to the error window",
             n_bus_err[BUS_ERR_STORE], n_err_stores);
    end
    if ((ev_wb == 0) || (ev_conflict == 0) || (ev_miss == 0) || (n_sc_ok == 0) ||
        (n_sc_fail == 0) || (n_amo == 0) || (n_dev == 0) || (n_st_err == 0) || (n_clean == 0) ||
        ((errs[0] + errs[1]) == 0) || ((merges[0] + merges[1]) == 0) || (hits[2] == 0) ||
        (errs[2] == 0) || (n_cbo[0] == 0) || (n_cbo[1] == 0) || (n_cbo[2] == 0) ||
        (n_cbo[3] == 0) || (n_cbo_hit == 0) || (n_cbo_mshr == 0) || (n_cbo_nc_zero == 0)) begin
      $fatal(1, "FAIL dcache: a feature was not exercised (counts above)");
    end
    err_burst();
    $display("dcache streaming misses, 100-cycle memory: %0d lines in %0d cycles, %0d.%02d B/cycle",
             StreamLines, stream_cycles, (StreamLines * 64) / stream_cycles,
             ((StreamLines * 6400) / stream_cycles) % 100);
    $write("dcache windowed stream, %0d loads per port, prefetcher %0s: ", WindowLoads,
           Prefetch ? "on" : "off");
    $display("%0d lines in %0d cycles, %0d.%02d B/cycle; prefetches issued %0d useful %0d",
             StreamLines, window_cycles, (StreamLines * 64) / window_cycles,
             ((StreamLines * 6400) / window_cycles) % 100, pf_issued, pf_useful);
    if (Prefetch && ((pf_issued == 0) || (pf_useful == 0) || (pf_useful > StreamLines))) begin
      $fatal(1, "FAIL dcache: the prefetcher did not run in the windowed stream");
    end
    if (!Prefetch && (pf_issued != 0)) begin
      $fatal(1, "FAIL dcache: a prefetch was issued with the prefetcher off");
    end
    $write("dcache stores that hit: 512 in %0d cycles; ", burst_cycles);
    $display("store stream: %0d lines in %0d cycles, %0d.%02d B/cycle", StreamLines, sstream_cycles,
             (StreamLines * 64) / sstream_cycles, ((StreamLines * 6400) / sstream_cycles) % 100);
    $display("PASS dcache %0d ways %0d KiB, %0d random cycles, every load and store checked",
             DcacheWays, DcacheBytes / 1024, RandomCycles);
    $finish;
  end

  initial begin
    #(longint'(Watchdog) * 10);
    $fatal(1, "FAIL dcache: watchdog after %0d cycles", Watchdog);
  end

endmodule
