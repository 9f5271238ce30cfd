// halt_drain: a drain meeting a halt's closing beat, and RUN = 0 with DRAIN in one write.
// One read credit and a read latency of 300 cycles (as halt_held_bytes).
// Case 1: a halt leaves descriptor 0 of a gather packet with 1 byte held; its closing beat
// (TLAST, one byte) is offered and the sink holds it off; then DRAIN is written. The beat
// already offered stays offered until the sink takes it (the sink fails a beat that is
// withdrawn or changed) and closes the packet with exactly descriptor 0's bytes; no null
// beat follows (the packet is no longer open); descriptor 0 gets no record, as the drain
// discards the responses that arrive while it is high; the channel stops.
// Case 2: a packet of two descriptors, the first of one burst with one byte beyond its full
// beats (held for the next beat), the second of two bursts; once the first descriptor's
// full beats have left and the second descriptor's first read is on the bus, one CTRL write
// sets RUN = 0 and DRAIN (DRAIN wins over RUN): no further data beat (the held byte is not
// sent, so no closing beat), exactly one null beat closes the packet, no record of either
// descriptor, STOPPED with nothing outstanding. Each case ends with the channel restarted
// and a complete packet.
class ut_test_halt_drain extends ut_test_base;
  function new(ut_env env);
    super.new(env, "halt_drain");
    watchdog_cycles = 300000;
  endfunction

  // Wait until a data AR of channel 0 reads address a; null on timeout.
  local task wait_ar(input longint unsigned a, output ut_axi_burst ar);
    longint unsigned t0;
    t0 = env.now();
    ar = null;
    while (ar == null && env.now() - t0 < 30000) begin
      foreach (env.mon.data_ar[0][j])
      if (env.mon.data_ar[0][j].addr == a) ar = env.mon.data_ar[0][j];
      if (ar == null) env.wait_cycles(1);
    end
  endtask

  local task restart_and_check(string what);
    ut_exp_desc e;
    bit         ok;
    env.flush_chan(0);
    env.sink.set_always();
    env.sw.start(0);
    post1e(0, data_base(0) + 64'h70_0000 + 64'd9, 64'(BURST_BYTES + 11), 1'b1, 1'b1, 1'b0, e);
    env.sw.ring(0);
    env.wait_quiet(40000, ok);
    void'(ut_dv_report::check(
        ok && e.recorded, $sformatf("%s: %s: the packet after the restart is missing", name, what)
    ));
  endtask

  local task case_closing_beat();
    ut_axis_collect  col;
    ut_exp_desc      ex     [$];
    ut_exp_desc      e;
    ut_axi_burst     ar;
    byte unsigned    b      [$];
    longint unsigned t0;
    longint unsigned l0;
    int              k;
    int              npk;
    int              beats0;
    int              nulls0;
    int              recs0;
    string           what;
    what = "drain while the closing beat waits";
    col  = new();
    env.sink.add_observer(col);
    l0 = 64'(2 * BURST_BYTES - DATA_BYTES + 1);
    for (int i = 0; i < 2; i++) begin
      post1e(0, data_base(0) + 64'(i) * 64'h1000 + 64'(5 + 3 * i),
             (i == 0) ? l0 : 64'(BURST_BYTES / 2 + 3), i == 0, i == 1, 1'b0, e);
      ex.push_back(e);
    end
    env.mon.clear();
    npk    = col.got[0].size();
    beats0 = env.sink.beats;
    nulls0 = env.sink.null_closes[0];
    k      = int'((l0 + 64'(DATA_BYTES) - 1) / 64'(DATA_BYTES)) - 1;
    env.sink.stall_before_beat(k, 1000000);
    env.sw.ring(0);
    wait_ar(ex[0].d.src_addr, ar);
    if (!ut_dv_report::check(ar != null, $sformatf("%s: %s: no data AR", name, what))) return;
    env.sw.halt(0);
    t0 = env.now();
    while (!(env.sink.beats == beats0 + k && env.sink.beat_waiting()) && env.now() - t0 < 30000)
      env.wait_cycles(1);
    void'(ut_dv_report::check(
        env.sink.beat_waiting() && env.eg_vif.tlast === 1'b1,
        $sformatf(
            "%s: %s: the closing beat is not offered", name, what)
    ));
    recs0 = env.cpl_sb.records[0];
    // DRAIN (RUN is already 0); the model stays in its halt expectations, so the closing
    // beat is matched as the end of the halted packet
    ut_drain_flags::set(0);
    env.sw.wr(env.sw.ch_reg(0, CH_CTRL), env.sw.ctrl[0] | (32'h1 << CTRL_DRAIN));
    env.wait_cycles(300);
    void'(ut_dv_report::check(
        env.sink.beat_waiting(), $sformatf("%s: %s: the offered beat is gone", name, what)
    ));
    env.sink.set_always();
    expect_stopped(0);
    void'(ut_dv_report::check(
        col.got[0].size() == npk + 1 && env.sink.null_closes[0] == nulls0,
        $sformatf(
            "%s: %s: %0d packets, %0d null beats after the drain, expected 1 and 0",
            name,
            what,
            col.got[0].size() - npk,
            env.sink.null_closes[0] - nulls0)
    ));
    if (col.got[0].size() == npk + 1) begin
      exp_bytes(ex, 0, 0, b);
      void'(check_pkt(col.got[0][npk], b, $sformatf("%s: %s: packet", name, what)));
    end
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == recs0 && !ex[1].recorded,
        $sformatf(
            "%s: %s: %0d records after the drain, expected none",
            name,
            what,
            env.cpl_sb.records[0] - recs0)
    ));
    void'(ut_dv_report::check(
        ars_of(
            0, ex[1]
        ) == 0 && env.mport.outstanding() == 0,
        $sformatf(
            "%s: %s: descriptor 1 read or reads outstanding at STOPPED", name, what)
    ));
    restart_and_check(what);
  endtask

  local task case_run_and_drain();
    ut_exp_desc      ex     [$];
    ut_exp_desc      e;
    ut_axi_burst     ar;
    longint unsigned t0;
    longint unsigned l0;
    longint unsigned bytes0;
    int              full;
    int              beats0;
    int              nulls0;
    int              recs0;
    string           what;
    what = "RUN = 0 and DRAIN in one write";
    l0   = 64'(BURST_BYTES - DATA_BYTES + 1);
    full = BURST_BEATS - 1;
    post1e(0, data_base(0) + 64'h20_0000, l0, 1'b1, 1'b0, 1'b0, e);
    ex.push_back(e);
    post1e(0, data_base(0) + 64'h21_0000 + 64'd7, 64'(2 * BURST_BYTES - 20), 1'b0, 1'b1, 1'b0, e);
    ex.push_back(e);
    env.mon.clear();
    beats0 = env.sink.beats;
    nulls0 = env.sink.null_closes[0];
    bytes0 = env.eg_sb.bytes[0];
    recs0  = env.cpl_sb.records[0];
    env.sw.ring(0);
    // descriptor 0's full beats have left, descriptor 1's first read is on the bus
    wait_ar(ex[1].d.src_addr, ar);
    t0 = env.now();
    while (env.sink.beats < beats0 + full && env.now() - t0 < 30000) env.wait_cycles(1);
    if (!ut_dv_report::check(
            ar != null && env.sink.beats == beats0 + full,
            $sformatf(
                "%s: %s: %0d beats sent before the write, expected %0d",
                name,
                what,
                env.sink.beats - beats0,
                full)
        )) begin
      return;
    end
    env.sw.drain(0);
    void'(ut_dv_report::check(
        ar.beats_done == 0,
        $sformatf(
            "%s: %s: descriptor 1's data came back before the write", name, what)
    ));
    expect_stopped(0);
    void'(ut_dv_report::check(
        env.sink.null_closes[0] == nulls0 + 1 && env.sink.beats == beats0 + full + 1,
        $sformatf(
            "%s: %s: %0d beats and %0d null beats in all, expected %0d and 1",
            name,
            what,
            env.sink.beats - beats0,
            env.sink.null_closes[0] - nulls0,
            full + 1)
    ));
    void'(ut_dv_report::check(
        env.eg_sb.bytes[0] - bytes0 == l0 - 1,
        $sformatf(
            "%s: %s: %0d bytes sent, expected %0d (the held byte not sent)",
            name,
            what,
            env.eg_sb.bytes[0] - bytes0,
            l0 - 1)
    ));
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == recs0 && env.mport.outstanding() == 0,
        $sformatf(
            "%s: %s: %0d records after the write or reads outstanding at STOPPED",
            name,
            what,
            env.cpl_sb.records[0] - recs0)
    ));
    expect_no_open_packet(0);
    env.wait_cycles(50);
    env.end_check();
    restart_and_check(what);
  endtask

  virtual task body();
    env.mcfg.rd_latency = 300;
    env.sw.setup_chan(0, 5, 1'b1, 0, 1, 1'b0, 1);
    env.sw.start(0);
    case_closing_beat();
    case_run_and_drain();
    finish_and_check(40000);
  endtask
endclass
