// desc_rd_err_resume: recovery from a descriptor read error fetches the posted descriptors
// again without a new doorbell (specification: registers, CTRL.RUN "resumes a channel in
// ERROR once STATUS.STOPPED reads 1", "Error-halt and recovery": "resumes with CTRL.RUN = 1
// (at the next descriptor)"; channel controller, ERROR to RUNNING "on run_set when idle";
// CTRL.CONT_ON_ERR "1: an error does not stop the channel"; fetcher, "the failing
// descriptor is fetched again later").
// Channel 0 MM2S, ring of 8; four descriptors of 100 bytes (SOP = EOP = 1) in slots 0 to 3,
// one DOORBELL write of 4; the descriptor port answers the beats of slot 1 with an error.
// Parts 1 (SLVERR) and 2 (DECERR), CONT_ON_ERR = 0: ERROR and then STOPPED (idle), ERR_LOG
// VALID with CODE RD_SLAVE or RD_DECODE and INDEX 1, IRQ_STATUS.ERR, slot 0's record
// (CPL_IDX 1), no record of slots 1 to 3 and no data read of them. The error range is
// removed, ERR_LOG.VALID and IRQ_STATUS cleared, CTRL written with RUN = 1: within
// ResumeBound core cycles of that write the descriptor port reads slot 1 again and slots 1 to
// 3 complete (records and packets checked by the scoreboards against the model), the state is
// RUNNING and ERR_LOG.VALID stays 0. Parts 3 (SLVERR) and 4 (DECERR), CONT_ON_ERR = 1: the
// error range is removed as soon as the first error beat has been returned (the read of
// slot 1 fails once); the channel stays RUNNING; the descriptor port reads slot 1 again
// RetryLo to RetryHi core cycles after that beat (registers, CTRL.CONT_ON_ERR: "reads the
// failing descriptor again about 4,096 core cycles (256 ticks of 16 cycles) after the
// failing read", with no doorbell; the window allows 128 cycles either way) and slots 1 to 3
// complete within RetryHi + ResumeBound cycles of it; ERR_LOG holds the event (VALID, the
// code, INDEX 1: "it is still logged") and IRQ_STATUS.ERR is 0 (set only on the entry into
// ERROR). In every part the only DOORBELL write of the channel is the
// first one (counted on the APB bus). The channel is aborted between parts (its ring starts
// over) and ERR_LOG.VALID cleared.
class ut_test_desc_rd_err_resume extends ut_test_base;
  localparam int RingLog2 = 3;
  localparam int NumDesc = 4;
  localparam int DescLen = 100;
  localparam int ErrSlot = 1;
  localparam int ResumeBound = 2000;  // RUN = 1 from ERROR to the last record
  // CONT_ON_ERR = 1: the failing slot is read again RetryLo to RetryHi cycles after the
  // error beat, and the last record follows within ResumeBound
  localparam int RetryInterval = 256 * 16;
  localparam int RetryLo = RetryInterval - 128;
  localparam int RetryHi = RetryInterval + 128;
  localparam int RetryBound = RetryHi + ResumeBound;

  function new(ut_env env);
    super.new(env, "desc_rd_err_resume");
    watchdog_cycles = 400000;
  endfunction

  // descriptor-port AR handshakes of channel 0 (cycle, first and last byte)
  local longint unsigned        ar_cycle                                         [$];
  local longint unsigned        ar_lo                                            [$];
  local longint unsigned        ar_hi                                            [$];
  local int                     db_writes;  // APB writes to channel 0's DOORBELL
  local logic            [15:0] db_addr;

  local task watch_ar();
    longint unsigned a;
    forever begin
      @(negedge env.d_vif.clk);
      if (env.d_vif.arvalid === 1'b1 && env.d_vif.arready === 1'b1 && env.d_vif.arid == 0) begin
        a = longint'(env.d_vif.araddr);
        ar_cycle.push_back(env.now());
        ar_lo.push_back(a);
        ar_hi.push_back(a + (longint'(env.d_vif.arlen) + 1) * longint'(DESC_STRB_W) - 1);
      end
    end
  endtask

  // One count per completed APB write to the DOORBELL (PREADY lasts one APB cycle).
  local task watch_apb();
    forever begin
      @(negedge env.apb_vif.pclk);
      if (env.apb_vif.psel === 1'b1 && env.apb_vif.penable === 1'b1 &&
          env.apb_vif.pready === 1'b1 && env.apb_vif.pwrite === 1'b1 &&
          env.apb_vif.paddr == db_addr) begin
        db_writes++;
      end
    end
  endtask

  // First descriptor-port read of channel 0 covering ring slot s at or after cycle t, or -1.
  local function longint slot_read_after(int s, longint unsigned t);
    longint unsigned a;
    a = env.sw.ring_base[0] + 64'(64 * s);
    foreach (ar_cycle[i]) begin
      if (ar_cycle[i] >= t && ar_lo[i] <= a && ar_hi[i] >= a) return longint'(ar_cycle[i]);
    end
    return -1;
  endfunction

  local function int recorded_from(ut_exp_desc ex[$], int lo);
    int n;
    n = 0;
    for (int i = lo; i < ex.size(); i++) if (ex[i].recorded) n++;
    return n;
  endfunction

  local task part(string what, logic [1:0] resp, bit cont);
    ut_exp_desc      ex      [$];
    ut_exp_desc      e;
    err_e            code;
    chan_state_e     st;
    bit              stopped;
    bit              busy;
    bit              ok;
    longint unsigned da;
    longint unsigned t0;
    longint          t_rd;
    int              err0;
    int              db0;
    int              bound;
    string           since;
    string           reread;
    code = (resp == AXI_RESP_DECERR) ? ERR_RD_DECODE : ERR_RD_SLAVE;
    env.sw.setup_chan(0, RingLog2, cont);
    env.sw.setup_irq(0, 1'b1, 1'b0);
    env.sw.start(0);
    for (int i = 0; i < NumDesc; i++) begin
      post1e(0, data_base(0) + 64'(i) * 64'h1000 + 64'(3 * i), 64'(DescLen), 1'b1, 1'b1, 1'b0, e);
      ex.push_back(e);
    end
    da = env.sw.ring_base[0] + 64'(64 * ErrSlot);
    env.dcfg.add_range(da, da + 63, resp, 1'b1, 1'b0);
    env.mon.clear();
    err0 = env.dport.stats.rd_err_beats;
    db0  = db_writes;
    env.sw.ring(0);
    if (!cont) begin
      wait_chan_state(0, ST_ERROR, 20000, ok);
      void'(ut_dv_report::check(
          ok, $sformatf("%s: %s: the channel did not enter ERROR", name, what)
      ));
      expect_stopped(0);
      env.sw.status(0, st, stopped, busy);
      void'(ut_dv_report::check(
          st == ST_ERROR && stopped,
          $sformatf(
              "%s: %s: state %s STOPPED %0d, expected ERROR and STOPPED",
              name,
              what,
              st.name(),
              stopped)
      ));
      void'(ut_dv_report::check(
          env.dport.stats.rd_err_beats > err0,
          $sformatf(
              "%s: %s: no error beat was returned", name, what)
      ));
      expect_reg(env.sw.ch_reg(0, CH_ERR_LOG),
                 (32'(ErrSlot) << 16) | (32'h1 << ERR_LOG_VALID) | 32'(code), $sformatf(
                 "%s: ERR_LOG", what));
      expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR, $sformatf(
                 "%s: IRQ_STATUS", what));
      expect_reg(env.sw.ch_reg(0, CH_CPL_IDX), 32'd1, $sformatf("%s: CPL_IDX", what));
      void'(ut_dv_report::check(
          ex[0].recorded && recorded_from(
              ex, 1
          ) == 0,
          $sformatf(
              "%s: %s: at the error-halt slot 0 recorded %0d, %0d of slots 1 to 3 recorded",
              name,
              what,
              ex[0].recorded,
              recorded_from(
                  ex, 1
              ))
      ));
      for (int i = 1; i < NumDesc; i++) begin
        void'(ut_dv_report::check(
            ars_of(
                0, ex[i]
            ) == 0,
            $sformatf(
                "%s: %s: slot %0d read on the data port after the error", name, what, i)
        ));
      end
      // recovery: error source removed, log and status cleared, RUN = 1
      env.dcfg.ranges.delete();
      env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
      env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
      bound = ResumeBound;
      t0    = env.now();
      env.sw.start(0);
    end else begin
      t0 = env.now();
      while (env.dport.stats.rd_err_beats == err0 && env.now() - t0 < 20000) env.wait_cycles(1);
      env.dcfg.ranges.delete();
      void'(ut_dv_report::check(
          env.dport.stats.rd_err_beats > err0,
          $sformatf(
              "%s: %s: no error beat was returned", name, what)
      ));
      bound = RetryBound;
      t0    = env.now();
    end
    while (recorded_from(
        ex, 1
    ) < NumDesc - 1 && env.now() - t0 < longint'(bound)) begin
      env.wait_cycles(1);
    end
    t_rd = slot_read_after(ErrSlot, t0);
    if (cont) since = "the error beat";
    else since = "the RUN write";
    if (t_rd < 0) reread = "not read again";
    else reread = "read again";
    ut_dv_report::info($sformatf(
                       {
                         "%s: %s: slot %0d read again %0d cycles after %s; %0d of slots ",
                         "1 to 3 recorded %0d cycles after it"
                       },
                       name,
                       what,
                       ErrSlot,
                       (t_rd < 0) ? -1 : t_rd - longint'(t0),
                       since,
                       recorded_from(
                           ex, 1
                       ),
                       env.now() - t0
                       ));
    void'(ut_dv_report::check(
        t_rd >= 0 && recorded_from(
            ex, 1
        ) == NumDesc - 1,
        $sformatf(
            {
              "%s: %s: within %0d cycles of %s: slot %0d %s, %0d of slots 1 to 3 ",
              "completed (no new doorbell)"
            },
            name,
            what,
            bound,
            since,
            ErrSlot,
            reread,
            recorded_from(
                ex, 1
            ))
    ));
    if (cont && t_rd >= 0) begin
      void'(ut_dv_report::check(
          t_rd - longint'(t0) >= RetryLo && t_rd - longint'(t0) <= RetryHi,
          $sformatf(
              "%s: %s: slot %0d read again %0d cycles after the error beat (%0d to %0d)",
              name,
              what,
              ErrSlot,
              t_rd - longint'(t0),
              RetryLo,
              RetryHi)
      ));
    end
    void'(ut_dv_report::check(
        db_writes == db0 + 1,
        $sformatf(
            "%s: %s: %0d DOORBELL writes, expected the one", name, what, db_writes - db0)
    ));
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_RUNNING, $sformatf("%s: %s: state %s, expected RUNNING", name, what, st.name())
    ));
    if (cont) begin
      expect_reg(env.sw.ch_reg(0, CH_ERR_LOG),
                 (32'(ErrSlot) << 16) | (32'h1 << ERR_LOG_VALID) | 32'(code), $sformatf(
                 "%s: ERR_LOG (logged, no halt)", what));
      expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h0, $sformatf("%s: IRQ_STATUS.ERR", what),
                 32'h1 << IRQ_STATUS_ERR);
    end else begin
      expect_reg(env.sw.ch_reg(0, CH_ERR_LOG), 32'h0, $sformatf("%s: ERR_LOG.VALID", what),
                 32'h1 << ERR_LOG_VALID);
    end
    if (recorded_from(ex, 1) == NumDesc - 1) finish_and_check(20000);
    // the next part starts over: abort (ring reset), log and status cleared
    env.dcfg.ranges.delete();
    env.sw.abort(0);
    expect_stopped(0);
    env.flush_chan(0);
    env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h3);
  endtask

  virtual task body();
    db_addr             = env.sw.ch_reg(0, CH_DOORBELL);
    env.mcfg.rd_latency = 20;
    fork
      watch_ar();
      watch_apb();
    join_none
    part("SLVERR, CONT_ON_ERR 0", AXI_RESP_SLVERR, 1'b0);
    part("DECERR, CONT_ON_ERR 0", AXI_RESP_DECERR, 1'b0);
    part("SLVERR, CONT_ON_ERR 1", AXI_RESP_SLVERR, 1'b1);
    part("DECERR, CONT_ON_ERR 1", AXI_RESP_DECERR, 1'b1);
    env.wait_cycles(50);
    env.end_check();
  endtask
endclass
