// ut_test_base: common frame of every test. run() names the test, starts the agents,
// resets the engine, sets up the global registers (tests of the engine), calls body() and
// ends with the one result line. Helpers for the tests of the egress path: buffer
// addresses, one-call descriptor posting, waiting for the expectations and the checks.
// Helpers for the write side (S2MM): channel setup, receive-buffer descriptors (1-D, 3-D,
// keyhole), ingress packets (made, predicted by the model, queued at the source), waits.
virtual class ut_test_base;
  ut_env                  env;
  string                  name;
  static longint unsigned watchdog_cycles = 200000;  // core cycles before the test fails

  function new(ut_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  pure virtual task body();

  // Tests of the engine set up its registers first; self-tests of the bench do not.
  virtual function bit uses_engine();
    return 1'b1;
  endfunction

  task run();
    ut_dv_report::test_name = name;
    ut_dv_report::info($sformatf("test %s, configuration %s, seed %0d", name, CFG_NAME, env.seed));
    if (uses_engine()) begin
      env.start();
      env.reset();
      env.sw.init_global();
    end else begin
      env.reset_loopback();
    end
    body();
    ut_dv_report::finish();
  endtask

  // Base of the data buffers of channel c (upper address bits set in chiplet-io).
  static function longint unsigned data_base(int c);
    longint unsigned base;
    base = (ADDR_W > 32) ? 64'h0000_7A5C_0000_0000 : 64'h4000_0000;
    return base + longint'(c) * 64'h0100_0000;
  endfunction

  // Post a one-dimensional descriptor; returns the expectation.
  task post1(input int c, input longint unsigned src, input longint unsigned len,
             input bit sop = 1'b1, input bit eop = 1'b1, input bit irq = 1'b0);
    ut_desc     d;
    ut_exp_desc e;
    d = ut_desc::make(src, len, sop, eop, 32'hA000_0000 | 32'(env.sw.posted[c]) | (32'(c) << 20));
    d.irq = irq;
    env.sw.post(c, d, e);
  endtask

  // Post a one-dimensional descriptor and return the model's expectation of it.
  task post1e(input int c, input longint unsigned src, input longint unsigned len, input bit sop,
              input bit eop, input bit irq, output ut_exp_desc e);
    ut_desc d;
    d = ut_desc::make(src, len, sop, eop, 32'hA000_0000 | 32'(env.sw.posted[c]) | (32'(c) << 20));
    d.irq = irq;
    env.sw.post(c, d, e);
  endtask

  // Channel c is STOPPED (or ERROR and idle) after a halt left the descriptors rest[] of
  // its ring unaccepted: forget the relaxed expectations and predict rest[] again as what
  // the channel does when RUN resumes it at the next descriptor. Those descriptors passed
  // the SOP/EOP sequence check when they were fetched; the first burst after a resume
  // starts a new packet (Transfer sequencer, "Drain, halt and abort"). Returns the
  // new expectations in the same order.
  function void expect_resume(int c, ut_exp_desc rest[$], ref ut_exp_desc now_exp[$]);
    env.flush_chan(c);
    now_exp.delete();
    if (rest.size() == 0) return;
    env.model.ch[c].chain_open = !rest[0].d.sop;
    foreach (rest[i])
    now_exp.push_back(env.model.predict(c, rest[i].index, rest[i].phase, rest[i].d));
  endfunction

  // Concatenated egress bytes that the model predicts for descriptors ex[lo..hi].
  static function void exp_bytes(ut_exp_desc ex[$], int lo, int hi, ref byte unsigned b[$]);
    b.delete();
    for (int i = lo; i <= hi && i < ex.size(); i++)
    foreach (ex[i].data[j]) b.push_back(ex[i].data[j]);
  endfunction

  // The packet got carries exactly the bytes b; reports the first difference.
  function bit check_pkt(ut_axis_pkt got, byte unsigned b[$], string what);
    if (got == null) return ut_dv_report::check(1'b0, $sformatf("%s: no packet", what));
    if (got.data.size() != b.size()) begin
      return ut_dv_report::check(
          1'b0,
          $sformatf(
              "%s: %0d bytes before TLAST, expected %0d", what, got.data.size(), b.size())
      );
    end
    foreach (b[i]) begin
      if (got.data[i] != b[i]) begin
        return ut_dv_report::check(
            1'b0, $sformatf("%s: byte %0d is 0x%02h, expected 0x%02h", what, i, got.data[i], b[i]));
      end
    end
    return 1'b1;
  endfunction

  // Data-port AR bursts of channel c (since the monitor was last cleared) that read bytes of
  // descriptor e (one-dimensional, not keyhole).
  function int ars_of(int c, ut_exp_desc e);
    int n;
    n = 0;
    foreach (env.mon.data_ar[c][i]) begin
      if (env.mon.data_ar[c][i].addr >= e.d.src_addr &&
          env.mon.data_ar[c][i].addr < e.d.src_addr + e.d.nbytes())
        n++;
    end
    return n;
  endfunction

  // Post a chain of one-dimensional descriptors (SOP on the first, EOP on the last).
  task post_chain(int c, longint unsigned addrs[$], longint unsigned lens[$]);
    foreach (addrs[i]) post1(c, addrs[i], lens[i], i == 0, i == addrs.size() - 1);
  endtask

  // A random buffer length: one byte, a beat, lengths ending on every lane, a few bursts.
  static function longint unsigned rand_len(ut_rng rng, int max_bursts = 4);
    case (rng.range(
        0, 5
    ))
      0:       return 64'd1;
      1:       return 64'(DATA_BYTES);
      2:       return rng.range(1, 64'(DATA_BYTES));
      3:       return rng.range(1, 64'(BURST_BYTES));
      default: return rng.range(1, 64'(max_bursts * BURST_BYTES));
    endcase
  endfunction

  // A random source address of channel c: any offset in a word, near 4 KB boundaries too.
  static function longint unsigned rand_addr(ut_rng rng, int c);
    longint unsigned a;
    a = data_base(c) + rng.range(0, 64'h3F) * 64'h1_0000 + rng.range(0, 64'hFFFF);
    if (rng.chance(20)) a = (a | 64'hFFF) - rng.range(0, 64'(2 * DATA_BYTES));
    return a;
  endfunction

  // Random sink backpressure and memory stalls, latency and reordering on the data port.
  function void stress(ut_rng rng, int ready_pct = 50, int stall_pct = 30, int latency = 20);
    env.sink.set_pct(ready_pct);
    env.mcfg.ar_stall_pct      = stall_pct;
    env.mcfg.rd_latency        = latency;
    env.mcfg.rd_latency_jitter = latency / 2;
    env.mcfg.r_gap_pct         = stall_pct / 3;
    env.mcfg.interleave_pct    = 20;
    env.dcfg.ar_stall_pct      = stall_pct;
    env.dcfg.aw_stall_pct      = stall_pct;
    env.dcfg.w_stall_pct       = stall_pct / 2;
    env.dcfg.rd_latency        = latency / 2;
  endfunction

  // Set up channel c with defaults and start it.
  task open_chan(int c, int log2_entries = 5, bit cont_on_err = 1'b1);
    env.sw.setup_chan(c, log2_entries, cont_on_err);
    env.sw.start(c);
  endtask

  // Wait until channel c reports STOPPED; a timeout fails the test.
  task expect_stopped(int c, int timeout = 40000);
    bit ok;
    env.sw.wait_stopped(c, timeout, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: ch%0d did not report STOPPED within %0d cycles", name, c, timeout)
    ));
  endtask

  // Poll STATUS of channel c until STATE reads s; ok = 0 on timeout (core cycles).
  task wait_chan_state(input int c, input chan_state_e s, input int timeout, output bit ok);
    chan_state_e     st;
    bit              stopped;
    bit              busy;
    longint unsigned t0;
    t0 = env.now();
    ok = 1'b0;
    while (env.now() - t0 < longint'(timeout)) begin
      env.sw.status(c, st, stopped, busy);
      if (st == s) begin
        ok = 1'b1;
        return;
      end
    end
  endtask

  // Read a register and compare it with an expected value.
  task expect_reg(logic [15:0] addr, logic [31:0] exp, string what, logic [31:0] mask = '1);
    logic [31:0] v;
    env.sw.rd(addr, v);
    void'(ut_dv_report::check(
        (v & mask) == (exp & mask),
        $sformatf(
            "%s: %s reads 0x%08h, expected 0x%08h (mask 0x%08h)", name, what, v, exp, mask)
    ));
  endtask

  // Channel c has stopped after a halt, drain or abort: no packet of it is left open on
  // egress (a drain closes an open one with its null beat).
  function void expect_no_open_packet(int c);
    void'(ut_dv_report::check(
        !env.sink.pkt_open(
            c
        ) && env.eg_sb.open_bytes(
            c
        ) == 0,
        $sformatf(
            "%s: ch%0d STOPPED with its packet left open on egress after %0d bytes",
            name,
            c,
            env.eg_sb.open_bytes(
                c
            ))
    ));
  endfunction

  // Abort channel c, wait for STOPPED, check that no packet of it is left open, then
  // restart it (restart_after_abort).
  task abort_and_restart(int c);
    env.sw.abort(c);
    expect_stopped(c);
    expect_no_open_packet(c);
    restart_after_abort(c);
  endtask

  // Channel c has stopped after an abort: check that its ring counts returned to 0, forget
  // its expectations and start it again on an empty ring.
  task restart_after_abort(int c);
    logic [31:0] v;
    env.sw.rd(env.sw.ch_reg(c, CH_FETCH_IDX), v);
    void'(ut_dv_report::check(
        v == 0, $sformatf("%s: ch%0d FETCH_IDX %0d after the abort", name, c, v)
    ));
    env.sw.rd(env.sw.ch_reg(c, CH_CPL_IDX), v);
    void'(ut_dv_report::check(
        v == 0, $sformatf("%s: ch%0d CPL_IDX %0d after the abort", name, c, v)
    ));
    env.flush_chan(c);
    env.sw.ring_restart(c);
    env.sw.start(c);
  endtask

  // Wait for every expectation, then run the end-of-test checks.
  task finish_and_check(int timeout = 100000);
    bit ok;
    env.wait_quiet(timeout, ok);
    env.wait_cycles(50);
    env.end_check();
  endtask
  // ------------------------------------------------------------ write side (S2MM)
  // Destination area of channel c (apart from the source buffers of data_base).
  static function longint unsigned dst_base(int c);
    return data_base(c) + 64'h0080_0000;
  endfunction

  // Set up channel c as an S2MM channel and start it.
  task open_s2mm(int c, int log2_entries = 5, bit cont_on_err = 1'b1, bit drop_mode = 1'b0);
    env.sw.setup_chan(c, log2_entries, cont_on_err, 0, 1, 1'b0, -1, -1, DIR_S2MM, 1'b0, drop_mode);
    env.sw.start(c);
  endtask

  // Set up channel c as an MM2MM channel and start it.
  task open_copy(int c, int log2_entries = 5, bit cont_on_err = 1'b1, int prio = 0, int weight = 1,
                 bit lat_class = 1'b0, int rd_credits = -1, int wr_credits = -1);
    env.sw.setup_chan(c, log2_entries, cont_on_err, prio, weight, lat_class, rd_credits, wr_credits,
                      DIR_MM2MM);
    env.sw.start(c);
  endtask

  // A receive-buffer descriptor (SOP = EOP = 1 as software writes every S2MM descriptor).
  static function ut_desc s2mm_desc(longint unsigned dst, longint unsigned x_len, int y = 1,
                                    int z = 1, int ys = 0, int zs = 0, bit keyhole = 1'b0);
    ut_desc d;
    d              = new();
    d.src_addr     = 0;
    d.dst_addr     = dst;
    d.x_len        = 32'(x_len);
    d.y_count      = 16'(y);
    d.z_count      = 16'(z);
    d.dst_y_stride = ys;
    d.dst_z_stride = zs;
    d.dst_keyhole  = keyhole;
    d.sop          = 1'b1;
    d.eop          = 1'b1;
    return d;
  endfunction

  // Post descriptor d on channel c with a running user tag; returns the expectation.
  task post_s2mm_d(input int c, input ut_desc d, output ut_exp_desc e);
    d.user_tag = 32'hB000_0000 | (32'(c) << 20) | 32'(env.sw.posted[c]);
    env.sw.post(c, d, e);
  endtask

  // Post a one-dimensional receive buffer of len bytes at dst.
  task post_rx(input int c, input longint unsigned dst, input longint unsigned len,
               output ut_exp_desc e);
    post_s2mm_d(c, s2mm_desc(dst, len), e);
  endtask

  // A packet of n bytes for TDEST t (random bytes from rng).
  static function ut_axis_pkt make_pkt(int t, int n, ut_rng rng);
    ut_axis_pkt p;
    p = new(t);
    for (int i = 0; i < n; i++) p.data.push_back(byte'(rng.next()));
    return p;
  endfunction

  // The model predicts packet p, then the source queues it.
  function void send_pkt(ut_axis_pkt p);
    env.model.ingress_packet(p);
    env.src.send(p);
  endfunction

  // Make and send a packet of n bytes for TDEST t.
  function ut_axis_pkt send_bytes(int t, int n, ut_rng rng);
    ut_axis_pkt p;
    p = make_pkt(t, n, rng);
    send_pkt(p);
    return p;
  endfunction

  // Wait until the source has sent every queued packet; a timeout fails the test.
  task wait_src_idle(int timeout = 100000);
    longint unsigned t0;
    t0 = env.now();
    while (!env.src.idle() && env.now() - t0 < longint'(timeout)) env.wait_cycles(1);
    void'(ut_dv_report::check(
        env.src.idle(),
        $sformatf(
            "%s: the ingress packets were not all taken within %0d cycles (%0d beats taken)",
            name,
            timeout,
            env.src.beats_sent)
    ));
  endtask

  // Wait until the records of channel c reach n; a timeout fails the test.
  task expect_records(int c, int n, int timeout = 50000);
    bit ok;
    env.sw.wait_records(c, n, timeout, ok);
    void'(ut_dv_report::check(
        ok,
        $sformatf(
            "%s: ch%0d has %0d records after %0d cycles, expected %0d",
            name,
            c,
            env.sw.cpl_cnt[c],
            timeout,
            n)
    ));
  endtask

  // The expectation e ended as predicted with bytes, EOP and code (a check of the model's
  // prediction against the test's own reading of the case).
  function void expect_wdesc(ut_exp_desc e, longint unsigned nbytes, bit eop, err_e err,
                             string what);
    void'(ut_dv_report::check(
        e.wr_ended && e.rec_bytes == nbytes && e.rec_eop == eop && e.err == err,
        $sformatf(
            {
              "%s: %s: model predicts %0d bytes EOP %0d code %0d (ended %0d), ",
              "the case has %0d %0d %0d"
            },
            name,
            what,
            e.rec_bytes,
            e.rec_eop,
            e.err,
            e.wr_ended,
            nbytes,
            eop,
            err)
    ));
  endfunction

  // Channel c's CNT_DROPS equals the model's count (read after the count settles).
  task expect_drops(int c);
    int n;
    env.wait_cycles(8);
    env.sw.cnt_drops(c, n);
    void'(ut_dv_report::check(
        n == env.model.ch[c].drops_expected,
        $sformatf(
            "%s: ch%0d CNT_DROPS reads %0d, expected %0d",
            name,
            c,
            n,
            env.model.ch[c].drops_expected)
    ));
  endtask

  // Data-port write bursts of channel c so far.
  function int wr_bursts(int c);
    return env.mport.stats.wr_bursts_per_id[c];
  endfunction

  // Bytes the open S2MM descriptors of channel c can still take (model).
  function longint unsigned wr_room(int c);
    longint unsigned n;
    n = 0;
    foreach (env.model.ch[c].wq[i]) begin
      n += env.model.ch[c].wq[i].d.nbytes() - env.model.ch[c].wq[i].wr_fill;
    end
    return n;
  endfunction

  // Send random packets of 1 to max_len bytes to channel c until every posted descriptor
  // of it has ended; no packet is longer than the room left, so none waits at the end.
  function void fill_posted(int c, ut_rng rng, int max_len, int empty_last_pct = 0);
    ut_axis_pkt      p;
    longint unsigned room;
    int              n;
    forever begin
      room = wr_room(c);
      if (room == 0 || env.model.ch[c].in_q.size() > 0) break;
      n = int'(rng.range(1, 64'(max_len)));
      if (64'(n) > room) n = int'(room);
      p            = make_pkt(c, n, rng);
      p.empty_last = (64'(n) < room) && rng.chance(empty_last_pct);
      send_pkt(p);
    end
  endfunction
endclass
