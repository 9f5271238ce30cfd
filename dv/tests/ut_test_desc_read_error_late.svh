// desc_read_error_late: a descriptor read error on a later descriptor of a fetch of PREFETCH
// descriptors (channel 0, CONT_ON_ERR clear). Specified (Descriptor fetcher, "Assembly and
// early checks" and "Rollback and retry"; Formats, "Error codes"; Registers, ERR_LOG and
// "Error-halt and recovery"): each descriptor is classified by itself at its last beat, so
// the descriptors before the failing one are kept and complete with their records, once; the
// failing one gets no record, the fetch count returns to the consume count (FETCH_IDX = the
// failing slot), the descriptors of the fetch after it are discarded, ERR_LOG holds the code
// of the first failing beat (SLVERR gives RD_SLAVE, DECERR RD_DECODE) and the failing slot,
// the channel enters ERROR (then STOPPED, IRQ_STATUS.ERR, the level line), and CTRL.RUN = 1
// fetches the posted descriptors again from the failing slot with no new doorbell. Case 1:
// SLVERR on beats after the first of the second descriptor of the fetch; after the range is
// removed and the clears, RUN alone: the first descriptor read of the channel is the failing
// slot, within RESUME_BOUND cycles, no slot before it is read again, and the failing slot and
// the ones after it complete (records and bytes from the model) with no doorbell. Case 2:
// DECERR on the last descriptor of the next fetch; recovery by abort (ring counts back to 0)
// and a new ring that completes.
class ut_desc_read_error_late_log extends ut_axi_observer;
  ut_axi_burst d_ar[$];  // descriptor-port AR handshakes of channel 0, in order

  virtual function void ar_accepted(string port, ut_axi_burst b);
    if (port == "desc" && b.id == 0) d_ar.push_back(b);
  endfunction
endclass

class ut_test_desc_read_error_late extends ut_test_base;
  // Cycles from the end of the CTRL.RUN write to the descriptor read of the failing slot:
  // the resume requests as a doorbell does (Descriptor fetcher, "Rollback and retry"), far
  // below the retry interval of 4,081 cycles.
  localparam int RESUME_BOUND = 64;

  function new(ut_env env);
    super.new(env, "desc_read_error_late");
  endfunction

  // Post PREFETCH one-dimensional descriptors of channel 0 into ex.
  task post_fetch(int base_tag, ref ut_exp_desc ex[$]);
    ut_exp_desc e;
    ex.delete();
    for (int i = 0; i < PREFETCH; i++) begin
      post1e(0, data_base(0) + 64'(base_tag + i) * 64'h1000 + 64'(i), 64'(BURST_BYTES + 5 * i),
             1'b1, 1'b1, 1'b0, e);
      ex.push_back(e);
    end
  endtask

  // The channel entered ERROR and stopped after the read error of slot k (fetch ex, the
  // failing one at position kf): the log, the interrupt, the fetch count, nothing of the
  // failing descriptor or later ones read or recorded.
  task check_halted(ut_exp_desc ex[$], int kf, err_e code, string what);
    bit          ok;
    chan_state_e st;
    bit          stopped;
    bit          busy;
    int          k;
    int          n_before;
    k = ex[kf].index;
    wait_chan_state(0, ST_ERROR, 20000, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: the channel did not enter ERROR", name, what)
    ));
    expect_stopped(0);
    env.wait_cycles(100);
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_ERROR && stopped && !busy,
        $sformatf(
            "%s: %s: state %s stopped %0d busy %0d", name, what, st.name(), stopped, busy)
    ));
    expect_reg(env.sw.ch_reg(0, CH_ERR_LOG),
               (32'(k) << ERR_LOG_INDEX_LSB) | (32'h1 << ERR_LOG_VALID) | 32'(code), {
               what, ": ERR_LOG"});
    expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR, {what, ": IRQ_STATUS"});
    void'(ut_dv_report::check(
        env.sys.irq === 1'b1, $sformatf("%s: %s: level line low in ERROR", name, what)
    ));
    expect_reg(env.sw.ch_reg(0, CH_FETCH_IDX), 32'(k), {what, ": FETCH_IDX (fetch rolled back)"});
    for (int i = kf; i < ex.size(); i++) begin
      void'(ut_dv_report::check(
          !ex[i].recorded && ars_of(
              0, ex[i]
          ) == 0,
          $sformatf(
              "%s: %s: slot %0d at or after the failing one: record %0d, %0d data reads",
              name,
              what,
              ex[i].index,
              ex[i].recorded,
              ars_of(
                  0, ex[i]
              ))
      ));
    end
    // the earlier ones are kept: accepted before the halt (recorded now) or held in the
    // prefetch store until the resume; either way never fetched again (FETCH_IDX above)
    n_before = 0;
    for (int i = 0; i < kf; i++) if (ex[i].recorded) n_before++;
    ut_dv_report::info($sformatf(
                       "%s: %s: %0d of the %0d descriptors before the failing one recorded %s",
                       name,
                       what,
                       n_before,
                       kf,
                       "before STOPPED"
                       ));
    expect_reg(env.sw.ch_reg(0, CH_CPL_IDX), 32'(ex[0].index + n_before), {what, ": CPL_IDX"});
  endtask

  virtual task body();
    ut_desc_read_error_late_log log;
    ut_exp_desc                 ex    [$];
    bit                         ok;
    longint unsigned            da;
    longint unsigned            t_wr;
    longint unsigned            t_run;
    int                         kf;
    log = new();
    env.dport.add_observer(log);
    env.mcfg.rd_latency = 20;
    env.sw.setup_chan(0, 5, 1'b0);
    env.sw.setup_irq(0, 1'b1, 1'b0);
    env.sw.start(0);
    // case 1: SLVERR on the words after the first beat of the second descriptor
    kf = 1;
    post_fetch(0, ex);
    da = env.sw.ring_base[0] + 64'(64 * ex[kf].index);
    env.dcfg.add_range(da + 16, da + 63, AXI_RESP_SLVERR, 1'b1, 1'b0);
    env.mon.clear();
    env.sw.ring(0);
    check_halted(ex, kf, ERR_RD_SLAVE, "case 1");
    void'(ut_dv_report::check(
        env.dport.stats.rd_err_beats > 0, $sformatf("%s: case 1: no error beat was sent", name)
    ));
    // resume: RUN alone (no doorbell) fetches the posted descriptors again from the failing
    // slot: nothing is read in ERROR before RUN; the channel's first descriptor-port read
    // after RUN is that slot, within RESUME_BOUND cycles of the end of the CTRL write, and
    // no slot before it is read again
    log.d_ar.delete();
    env.dcfg.ranges.delete();
    env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
    env.wait_cycles(4);
    void'(ut_dv_report::check(
        env.sys.irq === 1'b0, $sformatf("%s: case 1: level line high after the clears", name)
    ));
    void'(ut_dv_report::check(
        log.d_ar.size() == 0,
        $sformatf(
            "%s: case 1: %0d descriptor reads in ERROR before RUN", name, log.d_ar.size())
    ));
    log.d_ar.delete();
    t_wr = env.now();
    env.sw.start(0);
    t_run = env.now();
    while (log.d_ar.size() == 0 && env.now() - t_run < RESUME_BOUND) env.wait_cycles(1);
    void'(ut_dv_report::check(
        log.d_ar.size() > 0,
        $sformatf(
            "%s: case 1: no descriptor read within %0d cycles after RUN (no doorbell)",
            name,
            RESUME_BOUND)
    ));
    if (log.d_ar.size() > 0) begin
      ut_dv_report::info($sformatf(
                         "%s: case 1: first descriptor read %0d cycles %s, which took %0d",
                         name,
                         log.d_ar[0].accept_cycle - t_wr,
                         "after the start of the CTRL write",
                         t_run - t_wr
                         ));
      void'(ut_dv_report::check(
          log.d_ar[0].addr == da,
          $sformatf(
              "%s: case 1: first descriptor read after RUN at 0x%0h, expected slot %0d at 0x%0h",
              name,
              log.d_ar[0].addr,
              ex[kf].index,
              da)
      ));
    end
    // no doorbell: the failing slot and the ones after it complete (records and bytes
    // checked by the scoreboards against the model)
    env.wait_quiet(20000, ok);
    foreach (log.d_ar[i]) begin
      void'(ut_dv_report::check(
          log.d_ar[i].addr >= da,
          $sformatf(
              "%s: case 1: descriptor read at 0x%0h after RUN, before the failing slot at 0x%0h",
              name,
              log.d_ar[i].addr,
              da)
      ));
    end
    foreach (ex[i]) begin
      void'(ut_dv_report::check(
          ok && ex[i].recorded,
          $sformatf(
              "%s: case 1: slot %0d not completed after RUN without a doorbell", name, ex[i].index)
      ));
    end
    for (int i = kf; i < ex.size(); i++) begin
      void'(ut_dv_report::check(
          ars_of(
              0, ex[i]
          ) > 0,
          $sformatf(
              "%s: case 1: slot %0d at or after the failing one has no data read after RUN",
              name,
              ex[i].index)
      ));
    end
    expect_reg(env.sw.ch_reg(0, CH_FETCH_IDX), 32'(PREFETCH), "case 1: FETCH_IDX at the end");
    expect_reg(env.sw.ch_reg(0, CH_CPL_IDX), 32'(PREFETCH), "case 1: CPL_IDX at the end");
    expect_reg(env.sw.ch_reg(0, CH_ERR_LOG), 32'h0, "case 1: ERR_LOG.VALID at the end",
               32'h1 << ERR_LOG_VALID);
    env.wait_cycles(50);
    env.end_check();
    // case 2: DECERR on the last descriptor of the next fetch, recovery by abort
    kf = PREFETCH - 1;
    post_fetch(PREFETCH, ex);
    da = env.sw.ring_base[0] + 64'(64 * ex[kf].index);
    env.dcfg.add_range(da, da + 63, AXI_RESP_DECERR, 1'b1, 1'b0);
    env.mon.clear();
    env.sw.ring(0);
    check_halted(ex, kf, ERR_RD_DECODE, "case 2");
    env.dcfg.ranges.delete();
    env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
    abort_and_restart(0);
    post_fetch(2 * PREFETCH, ex);
    env.sw.ring(0);
    finish_and_check(20000);
    foreach (ex[i]) begin
      void'(ut_dv_report::check(
          ex[i].recorded,
          $sformatf(
              "%s: case 2: slot %0d not completed after the abort", name, ex[i].index)
      ));
    end
    expect_reg(env.sw.ch_reg(0, CH_CPL_IDX), 32'(PREFETCH), "case 2: CPL_IDX at the end");
  endtask
endclass
