// s2mm_keep: ingress TKEEP patterns that are not packed, and empty last beats. A hole in a
// middle beat, a hole on the last beat, a short beat before TLAST and a beat before TLAST
// with TKEEP zero: the leading bytes of the beat are written, the bytes above the first
// zero are not, the record has the bytes received and STREAM_FORMAT, later packets are
// unaffected. An empty last beat (TKEEP zero, TLAST) ends the packet without an error:
// after bytes (EOP = 1 with them), after a buffer filled exactly by the beat before it
// (that buffer EOP = 0, the next one 0 bytes and EOP = 1), and as a packet of its own.
class ut_test_s2mm_keep extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_keep");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    ut_rng                            rng;
    ut_exp_desc                       e;
    ut_exp_desc                       e2;
    ut_axis_pkt                       p;
    logic            [STREAM_W/8-1:0] k;
    longint unsigned                  a;
    int                               w;
    rng = new(env.seed, 1414);
    w   = DATA_BYTES;
    a   = dst_base(0);
    open_s2mm(0, 5);
    // a hole in the middle beat: lane w/2 off
    post_rx(0, a + 64'h1000, 64'(8 * w), e);
    p           = make_pkt(0, 3 * w, rng);
    p.keep_beat = 1;
    p.keep_val  = ~((STREAM_W / 8)'(1) << (w / 2));
    send_pkt(p);
    expect_wdesc(e, 64'(2 * w + w / 2), 1'b1, ERR_STREAM_FORMAT, "hole in a middle beat");
    // a hole on the last beat (lanes 0 and 2 of a three-byte tail)
    post_rx(0, a + 64'h2000 + 64'd5, 64'(8 * w), e);
    p           = make_pkt(0, 2 * w + 3, rng);
    p.keep_beat = 2;
    p.keep_val  = (STREAM_W / 8)'(5);
    send_pkt(p);
    expect_wdesc(e, 64'(2 * w + 1), 1'b1, ERR_STREAM_FORMAT, "hole on the last beat");
    // a short beat before TLAST (lanes 0..2 only)
    post_rx(0, a + 64'h3000, 64'(8 * w), e);
    p           = make_pkt(0, 3 * w, rng);
    p.keep_beat = 0;
    p.keep_val  = (STREAM_W / 8)'(7);
    send_pkt(p);
    expect_wdesc(e, 64'(2 * w + 3), 1'b1, ERR_STREAM_FORMAT, "short beat before TLAST");
    // TKEEP zero on a beat before TLAST: no byte of it, the buffer still STREAM_FORMAT
    post_rx(0, a + 64'h4000 + 64'd1, 64'(8 * w), e);
    p           = make_pkt(0, 3 * w, rng);
    p.keep_beat = 1;
    p.keep_val  = '0;
    send_pkt(p);
    expect_wdesc(e, 64'(2 * w), 1'b1, ERR_STREAM_FORMAT, "empty beat before TLAST");
    // a clean packet after them
    post_rx(0, a + 64'h5000, 64'(8 * w), e);
    void'(send_bytes(0, 5 * w + 1, rng));
    expect_wdesc(e, 64'(5 * w + 1), 1'b1, ERR_OK, "clean packet");
    env.sw.ring(0);
    // empty last beat after bytes
    post_rx(0, a + 64'h6000 + 64'd2, 64'(8 * w), e);
    p            = make_pkt(0, 2 * w, rng);
    p.empty_last = 1'b1;
    send_pkt(p);
    expect_wdesc(e, 64'(2 * w), 1'b1, ERR_OK, "empty last beat after bytes");
    // a buffer filled by the beat before the empty last beat
    post_rx(0, a + 64'h7000, 64'(2 * w), e);
    post_rx(0, a + 64'h8000, 64'(2 * w), e2);
    p            = make_pkt(0, 2 * w, rng);
    p.empty_last = 1'b1;
    send_pkt(p);
    expect_wdesc(e, 64'(2 * w), 1'b0, ERR_OK, "filled before the empty last beat");
    expect_wdesc(e2, 64'd0, 1'b1, ERR_OK, "ended by the empty last beat alone");
    // a packet that is only an empty last beat
    post_rx(0, a + 64'h9000, 64'(2 * w), e);
    p = make_pkt(0, 0, rng);
    send_pkt(p);
    expect_wdesc(e, 64'd0, 1'b1, ERR_OK, "packet of one empty beat");
    post_rx(0, a + 64'hA000 + 64'd3, 64'(2 * w), e);
    void'(send_bytes(0, w + 2, rng));
    env.sw.ring(0);
    finish_and_check(60000);
  endtask
endclass
