// s2mm_halt: halt (RUN = 0) of an S2MM channel in mid-packet: the source holds a packet
// after a few beats, the channel is halted, the packet is let go: the buffer in progress
// still completes at the packet's TLAST (all bytes, EOP = 1, written before STOPPED); a
// buffer accepted without bytes ends with 0 bytes and EOP = 0 (or stays unaccepted and
// has no record). STOPPED follows. A packet sent to the stopped channel waits at the
// port (at most two beats taken, TREADY low); RUN = 1 again and it lands in the next
// buffer. Then a halt with no packet in progress: the accepted buffer ends at once with 0
// bytes and EOP = 0 or stays unaccepted.
class ut_test_s2mm_halt extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_halt");
    watchdog_cycles = 300000;
  endfunction

  // Wait until the source holds packet p at its pause beat.
  local task wait_paused(ut_axis_pkt p);
    longint unsigned t0;
    t0 = env.now();
    while (!(env.src.current() == p && env.src.current_beat() == p.pause_beat) &&
           env.now() - t0 < 20000)
      env.wait_cycles(1);
    void'(ut_dv_report::check(
        env.src.current() == p && env.src.current_beat() == p.pause_beat,
        "s2mm_halt: the packet did not reach its pause"
    ));
  endtask

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e0;
    ut_exp_desc e1;
    ut_exp_desc e2;
    ut_axis_pkt p;
    ut_axis_pkt q;
    int         r0;
    rng                 = new(env.seed, 1515);
    env.mcfg.wr_latency = 40;
    open_s2mm(0, 4);
    post_rx(0, dst_base(0) + 64'h1000 + 64'd3, 64'(4 * BURST_BYTES), e0);
    post_rx(0, dst_base(0) + 64'h2_0000, 64'(BURST_BYTES), e1);
    post_rx(0, dst_base(0) + 64'h3_0000, 64'(BURST_BYTES), e2);
    env.sw.ring(0);
    env.wait_cycles(300);
    p            = make_pkt(0, 3 * BURST_BYTES + 5, rng);
    p.pause_beat = BURST_BEATS + 2;
    send_pkt(p);
    wait_paused(p);
    env.wait_cycles(50);
    env.sw.halt(0);
    env.wait_cycles(100);
    p.released = 1'b1;
    expect_stopped(0);
    void'(ut_dv_report::check(
        e0.recorded, "s2mm_halt: the buffer in progress has no record at STOPPED"
    ));
    expect_wdesc(e0, 64'(3 * BURST_BYTES + 5), 1'b1, ERR_OK, "buffer in progress");
    r0 = env.cpl_sb.records[0];
    ut_dv_report::info($sformatf(
                       "s2mm_halt: %0d records at STOPPED (buffers ended empty: %0d)", r0, r0 - 1));
    void'(ut_dv_report::check(
        !e1.recorded || (e1.rec_bytes == 0 && !e1.rec_eop),
        "s2mm_halt: the empty buffer's record is not 0 bytes with EOP 0"
    ));
    // a packet for the stopped channel waits at the port
    q = send_bytes(0, 4 * DATA_BYTES, rng);
    env.wait_cycles(400);
    void'(ut_dv_report::check(
        env.src.current() == q && env.src.current_beat() <= 2,
        $sformatf(
            "s2mm_halt: the stopped channel took %0d beats of a packet",
            (env.src.current() == q) ? env.src.current_beat() : q.num_beats())
    ));
    void'(ut_dv_report::check(env.cpl_sb.records[0] == r0, "s2mm_halt: a record while stopped"));
    env.sw.start(0);
    wait_src_idle(20000);
    expect_records(0, r0 + 1, 20000);
    // halt with no packet in progress: the accepted empty buffer ends at once or waits
    env.wait_cycles(200);
    r0 = env.cpl_sb.records[0];
    env.sw.halt(0);
    expect_stopped(0);
    ut_dv_report::info(
        $sformatf(
        "s2mm_halt: %0d buffers ended empty by the second halt", env.cpl_sb.records[0] - r0));
    foreach (env.model.ch[0].exp_q[i]) begin
      void'(ut_dv_report::check(env.model.ch[0].exp_q[i].optional,
                                "s2mm_halt: a record still required after the halt"));
    end
    env.end_check();
  endtask
endclass
