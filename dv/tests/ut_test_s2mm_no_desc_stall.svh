// s2mm_no_desc_stall: a channel without a receive buffer stalls the ingress only while its
// beat waits. Packets of a channel with buffers flow with TREADY high (a few cycles of
// wait at each buffer change at most); a packet of a channel with no buffer (and not in
// drop mode) is taken at most two beats deep (the port's beat and skid registers), then
// TREADY stays low, also for the packets queued behind it; once a buffer is posted, the
// waiting packet lands in it whole and the traffic behind it flows again.
class ut_test_s2mm_no_desc_stall extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_no_desc_stall");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e;
    ut_exp_desc ew;
    ut_axis_pkt p;
    int         a;
    int         b;
    int         w0;
    rng = new(env.seed, 1010);
    a   = 0;
    b   = (NUM_CH > 1) ? 1 : 0;
    open_s2mm(a, 4);
    open_s2mm(b, 4);
    // channel a with buffers: the stream flows
    for (int i = 0; i < 4; i++) begin
      post_rx(a, dst_base(a) + 64'(i) * 64'h1000, 64'(2 * BURST_BYTES), e);
    end
    env.sw.ring(a);
    env.wait_cycles(300);
    for (int i = 0; i < 4; i++) void'(send_bytes(a, 2 * BURST_BYTES, rng));
    expect_records(a, 4);
    ut_dv_report::info($sformatf(
                       "s2mm_no_desc_stall: %0d beats with buffers waited %0d cycles",
                       env.src.beats_sent,
                       env.src.wait_cycles
                       ));
    void'(ut_dv_report::check(
        env.src.wait_cycles <= 4 * 16,
        $sformatf(
            "s2mm_no_desc_stall: TREADY low %0d cycles for a channel with buffers",
            env.src.wait_cycles)
    ));
    // channel b without a buffer: at most two beats taken, then TREADY stays low
    p = send_bytes(b, 6 * DATA_BYTES, rng);
    for (int i = 0; i < 2; i++)
      post_rx(a, dst_base(a) + 64'h10_0000 + 64'(i) * 64'h1000, 64'(BURST_BYTES), e);
    env.sw.ring(a);
    void'(send_bytes(a, BURST_BYTES, rng));  // queued behind the waiting packet
    env.wait_cycles(600);
    w0 = env.src.wait_cycles;
    void'(ut_dv_report::check(
        env.src.current() == p && env.src.current_beat() <= 2,
        $sformatf(
            "s2mm_no_desc_stall: %0d beats of the packet without a buffer taken (at most 2)",
            (env.src.current() == p) ? env.src.current_beat() : p.num_beats())
    ));
    void'(ut_dv_report::check(
        env.src.wait_cycles_tid[b] >= 400,
        $sformatf(
            "s2mm_no_desc_stall: the waiting beat saw TREADY low only %0d cycles",
            env.src.wait_cycles_tid[b])
    ));
    // a buffer for channel b: the packet lands whole, the queued one follows
    post_rx(b, dst_base(b) + 64'h20_0000 + 64'd7, 64'(8 * DATA_BYTES), ew);
    env.sw.ring(b);
    void'(send_bytes(a, BURST_BYTES - 1, rng));
    finish_and_check(50000);
    expect_wdesc(ew, 64'(6 * DATA_BYTES), 1'b1, ERR_OK, "the packet that waited");
  endtask
endclass
