// cov_s2mm_ends: TKEEP errors on the first beat of a packet and packet ends against buffer
// ends that the directed S2MM tests leave out. TKEEP: a hole in the first beat of a packet
// of three bursts (the buffer's first burst fails), a hole in a packet of one beat, TKEEP
// zero on the first beat of a three-beat packet (the leading bytes of each beat are
// written, the record has the bytes received and STREAM_FORMAT). Ends: a packet of exactly
// two bursts into a buffer of four (it ends at a burst's end: EOP = 1, no trimmed burst); a
// buffer that fills inside an ingress beat (EOP = 0 with its bytes, the rest of the beat
// and the packet in the next buffer, EOP = 1); a buffer that fills at the end of a beat
// (the same with the next beat); a buffer that ends on a word boundary inside a beat, the
// next one word aligned (the beat continues into it). Drop mode (channel 1): a packet of
// one beat with no buffer dropped whole (CNT_DROPS equal to the model's count), the next
// one lands. Then a halt with no packet in
// progress and an accepted buffer of several bursts: no write burst, its record optional
// (0 bytes and EOP = 0, or none), STOPPED. Expected values are the test's reading of each
// case (bytes, EOP, code), checked against the model and then by the completion and
// memory scoreboards.
class ut_test_cov_s2mm_ends extends ut_test_base;
  function new(ut_env env);
    super.new(env, "cov_s2mm_ends");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    ut_exp_desc      e2;
    ut_axis_pkt      p;
    longint unsigned a;
    longint unsigned bb;
    int              w;
    int              n_bursts;
    rng = new(env.seed, 2323);
    w   = DATA_BYTES;
    bb  = 64'(BURST_BYTES);
    a   = dst_base(0);
    open_s2mm(0, 5);
    // a hole in the first beat (lane w/2 off) of a packet of three bursts: w/2 bytes of
    // that beat, then full beats; the first of the buffer's bursts carries the error
    post_rx(0, a + 64'h1000 + 64'd1, 4 * bb, e);
    p           = make_pkt(0, int'(3 * bb), rng);
    p.keep_beat = 0;
    p.keep_val  = ~((STREAM_W / 8)'(1) << (w / 2));
    send_pkt(p);
    expect_wdesc(e, 3 * bb - 64'(w / 2), 1'b1, ERR_STREAM_FORMAT, "hole in the first beat");
    // a packet of one beat with a hole: its leading w/2 bytes
    post_rx(0, a + 64'h2000, 64'(8 * w), e);
    p           = make_pkt(0, w, rng);
    p.keep_beat = 0;
    p.keep_val  = ~((STREAM_W / 8)'(1) << (w / 2));
    send_pkt(p);
    expect_wdesc(e, 64'(w / 2), 1'b1, ERR_STREAM_FORMAT, "hole in a packet of one beat");
    // TKEEP zero on the first beat: no byte of it, then two full beats
    post_rx(0, a + 64'h3000 + 64'd2, 64'(8 * w), e);
    p           = make_pkt(0, 3 * w, rng);
    p.keep_beat = 0;
    p.keep_val  = '0;
    send_pkt(p);
    expect_wdesc(e, 64'(2 * w), 1'b1, ERR_STREAM_FORMAT, "empty first beat");
    // a packet of two bursts into a buffer of four: it ends at a burst's end
    post_rx(0, a + 64'h4000, 4 * bb, e);
    void'(send_bytes(0, int'(2 * bb), rng));
    expect_wdesc(e, 2 * bb, 1'b1, ERR_OK, "packet ends at a burst's end");
    // the buffer fills inside the second beat of a three-beat packet
    post_rx(0, a + 64'h5000, 64'(w + 3), e);
    post_rx(0, a + 64'h6000 + 64'd1, 64'(4 * w), e2);
    void'(send_bytes(0, 3 * w, rng));
    expect_wdesc(e, 64'(w + 3), 1'b0, ERR_OK, "buffer full inside a beat");
    expect_wdesc(e2, 64'(2 * w - 3), 1'b1, ERR_OK, "rest of the beat and the packet");
    // the buffer fills at the end of the second beat
    post_rx(0, a + 64'h7000 + 64'd5, 64'(2 * w), e);
    post_rx(0, a + 64'h8000, 64'(4 * w), e2);
    void'(send_bytes(0, 3 * w, rng));
    expect_wdesc(e, 64'(2 * w), 1'b0, ERR_OK, "buffer full at a beat's end");
    expect_wdesc(e2, 64'(w), 1'b1, ERR_OK, "the packet's last beat");
    // a buffer that ends on a word boundary inside a beat (start lane 5, 2w - 5 bytes), the
    // next one word aligned: the beat goes on into the next buffer at the same rotation
    // (both buffers accepted and their plans shown before the packet comes)
    post_rx(0, a + 64'h9000 + 64'd5, 64'(2 * w - 5), e);
    post_rx(0, a + 64'hA000, 64'(4 * w), e2);
    env.sw.ring(0);
    env.wait_cycles(400);
    void'(send_bytes(0, 3 * w, rng));
    expect_wdesc(e, 64'(2 * w - 5), 1'b0, ERR_OK, "buffer full on a word boundary in a beat");
    expect_wdesc(e2, 64'(w + 5), 1'b1, ERR_OK, "rest of the packet, aligned buffer");
    env.sw.ring(0);
    finish_and_check(150000);
    // drop mode (channel 1): a packet of one beat with no buffer is dropped whole; the
    // next packet lands in the buffer posted after it
    open_s2mm(1, 5, 1'b1, 1'b1);
    void'(send_bytes(1, w - 1, rng));
    wait_src_idle(20000);
    expect_drops(1);
    post_rx(1, dst_base(1) + 64'h1000 + 64'd2, 64'(4 * w), e);
    env.sw.ring(1);
    env.wait_cycles(300);
    void'(send_bytes(1, 2 * w + 1, rng));
    expect_wdesc(e, 64'(2 * w + 1), 1'b1, ERR_OK, "the packet after the dropped one");
    finish_and_check(50000);
    n_bursts = wr_bursts(0);
    // a halt with no packet in progress and an accepted buffer of several bursts: it ends at
    // once with 0 bytes and EOP = 0 (its later bursts cut) or stays unaccepted
    post_rx(0, a + 64'hB000 + 64'd5, 3 * bb, e);
    env.sw.ring(0);
    env.wait_cycles(300);
    env.sw.halt(0);
    expect_stopped(0);
    void'(ut_dv_report::check(
        e.optional, $sformatf("%s: the buffer's record is still required after the halt", name)
    ));
    void'(ut_dv_report::check(
        wr_bursts(
            0
        ) == n_bursts,
        $sformatf(
            "%s: %0d write bursts after the halt", name, wr_bursts(0) - n_bursts)
    ));
    env.end_check();
  endtask
endclass
