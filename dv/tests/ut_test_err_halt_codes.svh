// err_halt_codes: error-halt (CONT_ON_ERR clear) on the codes error_resume and
// desc_read_error do not reach: RD_DECODE (a source beyond the top), DESC_FORMAT (SOP
// without an open chain), CHAIN_TIMEOUT (an SOP descriptor whose EOP descriptor is not
// published within CHAIN_TIMEOUT = 8 ticks) and CHAIN_LENGTH (a chain of PREFETCH + 1
// descriptors, the timeout off). In each round a good packet comes first; the later good
// descriptors reach the ring after the error (descriptor-port latency 300 cycles, rung after
// the first fetch returned). Checked: the channel enters ERROR and then reads STOPPED,
// ERR_LOG holds the code and the ring index of the first failing descriptor, IRQ_STATUS.ERR
// and the level line are set, the records form a prefix of the ring that ends at or after
// the failing descriptor (exactly there for the single-descriptor codes), nothing after the
// prefix is read or sent. After the clears, RUN (with CONT_ON_ERR now set, as a broken
// chain's later descriptors carry its code too) resumes at the next descriptor: the broken
// chain's rest completes with its code and 0 bytes, the good descriptors with their
// packets. The model predicts every record; for a broken chain the test replaces the code
// and byte count of its descriptors as the fetcher's chain-break rule specifies (Descriptor
// fetcher, "Prefetch store and offers"). The channel is aborted between rounds.
class ut_test_err_halt_codes extends ut_test_base;
  function new(ut_env env);
    super.new(env, "err_halt_codes");
    watchdog_cycles = 400000;
  endfunction

  // A descriptor of a broken chain: the break's code, no bytes, no packet.
  local function void broken(ut_exp_desc e, err_e code);
    int k;
    e.err       = code;
    e.rec_bytes = 0;
    e.data.delete();
    k = -1;
    foreach (env.model.ch[0].pkt_q[i]) if (env.model.ch[0].pkt_q[i] == e.pkt) k = i;
    if (k >= 0) env.model.ch[0].pkt_q.delete(k);
    if (e.pkt != null) e.pkt.data.delete();
  endfunction

  local task run_round(err_e code);
    ut_axis_collect  col;
    ut_exp_desc      ex      [$];
    ut_exp_desc      rest    [$];
    ut_exp_desc      resumed [$];
    ut_exp_desc      e;
    ut_desc          d;
    ut_desc          dl;
    int              idx_l;
    int              first;
    int              nchain;
    int              n;
    int              npk;
    bit              ok;
    chan_state_e     st;
    bit              stopped;
    bit              busy;
    longint unsigned t0;
    string           what;
    what = code.name();
    // the partial-chain timeout only in its own round (a chain of PREFETCH + 1 descriptors
    // fetched over several round trips would otherwise be broken by the timeout first)
    env.sw.wr(REG_CHAIN_TIMEOUT, (code == ERR_CHAIN_TIMEOUT) ? 32'd8 : 32'd0);
    col = new();
    env.sink.add_observer(col);
    env.sw.setup_chan(0, 4, 1'b0);
    env.sw.setup_irq(0, 1'b1, 1'b0);
    env.sw.start(0);
    env.mon.clear();
    env.dcfg.rd_latency = 300;
    first               = 1;
    nchain              = 1;
    post1e(0, data_base(0) + 64'h100 + 64'd7, 64'(2 * BURST_BYTES + 3), 1'b1, 1'b1, 1'b0, e);
    ex.push_back(e);
    case (code)
      ERR_RD_DECODE: begin
        d = ut_desc::make((64'h1 << ADDR_W) - 64'd20, 64'd64);
        env.sw.post(0, d, e);
        ex.push_back(e);
      end
      ERR_DESC_FORMAT: begin
        d = ut_desc::make(data_base(0) + 64'h2000, 64'd64, 1'b0, 1'b1);
        env.sw.post(0, d, e);
        ex.push_back(e);
      end
      ERR_CHAIN_TIMEOUT: begin
        post1e(0, data_base(0) + 64'h2000 + 64'd1, 64'(BURST_BYTES), 1'b1, 1'b0, 1'b0, e);
        ex.push_back(e);
        broken(e, ERR_CHAIN_TIMEOUT);
        env.model.ch[0].relax_after(e.seq);
        dl = ut_desc::make(data_base(0) + 64'h3000, 64'(DATA_BYTES + 2), 1'b0, 1'b1, 32'hB0B0_0002);
        env.sw.reserve(0, dl, idx_l);
      end
      default: begin  // CHAIN_LENGTH
        nchain = PREFETCH + 1;
        for (int i = 0; i < nchain; i++) begin
          post1e(0, data_base(0) + 64'h2000 + 64'(i) * 64'h1000 + 64'(i), 64'(BURST_BYTES + i),
                 i == 0, i == nchain - 1, 1'b0, e);
          ex.push_back(e);
        end
        env.model.ch[0].relax_after(ex[first].seq);
      end
    endcase
    void'(ut_dv_report::check(
        ex[first].err == code,
        $sformatf(
            "%s: %s: the failing descriptor is predicted as %s", name, what, ex[first].err.name())
    ));
    env.sw.ring(0);
    t0 = env.now();
    while (env.mon.desc_rlast_cycle[0].size() == 0 && env.now() - t0 < 5000) env.wait_cycles(1);
    // the good descriptors after the error reach the ring after the first fetch
    if (code != ERR_CHAIN_TIMEOUT) begin
      for (int i = 0; i < 2; i++) begin
        post1e(0, data_base(0) + 64'h9000 + 64'(i) * 64'h1000 + 64'(5 * i),
               64'(BURST_BYTES + 7 * i), 1'b1, 1'b1, 1'b0, e);
        ex.push_back(e);
      end
      env.sw.ring(0);
    end
    wait_chan_state(0, ST_ERROR, 40000, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: the channel did not enter ERROR", name, what)
    ));
    expect_stopped(0);
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_ERROR && stopped && !busy,
        $sformatf(
            "%s: %s: state %s stopped %0d busy %0d", name, what, st.name(), stopped, busy)
    ));
    expect_reg(env.sw.ch_reg(0, CH_ERR_LOG),
               (32'(ex[first].index) << 16) | (32'h1 << ERR_LOG_VALID) | 32'(code), $sformatf(
               "%s: ERR_LOG", what));
    expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR, $sformatf(
               "%s: IRQ_STATUS", what));
    void'(ut_dv_report::check(
        env.sys.irq === 1'b1, $sformatf("%s: %s: irq line low in ERROR", name, what)
    ));
    n = 0;
    while (n < ex.size() && ex[n].recorded) n++;
    void'(ut_dv_report::check(
        n >= first + 1 && (nchain > 1 || n == first + 1) && n <= first + nchain,
        $sformatf(
            "%s: %s: %0d records at the error-halt, expected %0d%s",
            name,
            what,
            n,
            first + 1,
            (nchain > 1) ? " or more of the broken chain" : "")
    ));
    for (int i = n; i < ex.size(); i++) begin
      void'(ut_dv_report::check(
          !ex[i].recorded && (ex[i].data.size() == 0 || ars_of(
              0, ex[i]
          ) == 0),
          $sformatf(
              "%s: %s: descriptor %0d recorded or read after the error-halt", name, what, i)
      ));
    end
    npk = 0;
    for (int i = 0; i < n; i++) if (ex[i].data.size() > 0) npk++;
    void'(ut_dv_report::check(
        col.got[0].size() == npk,
        $sformatf(
            "%s: %s: %0d packets before the resume, expected %0d",
            name,
            what,
            col.got[0].size(),
            npk)
    ));
    env.wait_cycles(50);
    env.end_check();
    // recovery: clears, then RUN with CONT_ON_ERR set resumes at the next descriptor
    env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
    env.dcfg.rd_latency = 4;
    rest.delete();
    if (code == ERR_CHAIN_TIMEOUT) begin
      // the EOP descriptor is published now; it still belongs to the broken chain
      rest.push_back(env.sw.publish(0, idx_l, dl, env.sw.lap_phase(0, idx_l)));
      for (int i = 0; i < 2; i++) begin
        post1e(0, data_base(0) + 64'h9000 + 64'(i) * 64'h1000 + 64'(5 * i),
               64'(BURST_BYTES + 7 * i), 1'b1, 1'b1, 1'b0, e);
        rest.push_back(e);
      end
    end
    for (int i = n; i < ex.size(); i++) rest.push_back(ex[i]);
    env.sw.ctrl[0] |= 32'h1 << CTRL_CONT_ON_ERR;
    env.model.ch[0].cont_on_err = 1'b1;
    expect_resume(0, rest, resumed);
    if (code == ERR_CHAIN_TIMEOUT) broken(resumed[0], ERR_CHAIN_TIMEOUT);
    if (code == ERR_CHAIN_LENGTH) begin
      for (int i = 0; i < first + nchain - n; i++) broken(resumed[i], ERR_CHAIN_LENGTH);
    end
    env.sw.start(0);
    env.sw.ring(0);
    env.wait_quiet(40000, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: the resumed channel did not finish", name, what)
    ));
    foreach (resumed[i]) begin
      void'(ut_dv_report::check(
          resumed[i].recorded,
          $sformatf(
              "%s: %s: resumed descriptor %0d not recorded", name, what, i)
      ));
    end
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_RUNNING, $sformatf("%s: %s: state %s after the resume", name, what, st.name())
    ));
    env.wait_cycles(50);
    env.end_check();
    env.sw.abort(0);
    expect_stopped(0);
    env.flush_chan(0);
    env.sw.ring_restart(0);
    env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
  endtask

  virtual task body();
    env.mcfg.rd_latency = 40;
    run_round(ERR_RD_DECODE);
    run_round(ERR_DESC_FORMAT);
    run_round(ERR_CHAIN_TIMEOUT);
    run_round(ERR_CHAIN_LENGTH);
    env.sw.setup_chan(0, 4, 1'b1);
    env.sw.start(0);
    post1(0, data_base(0) + 64'h40_0003, 64'(BURST_BYTES + 1));
    env.sw.ring(0);
    finish_and_check(20000);
  endtask
endclass
