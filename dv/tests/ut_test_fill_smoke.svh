// fill_smoke, fill_perf_smoke: directed smoke tests of fill descriptors (OPCODE 1).
// The test writes each fill descriptor into the ring itself (OPCODE 1, FILL_MODE in word 0
// bits 13:12, FILL_PATTERN in word 3 bits 63:0) and computes the bytes it must write from
// the specification's formula (byte k: constant byte, pattern byte k mod 8, or byte k mod 4
// of seed + k div 4) into a scratch area; the reference model is asked to predict, in its
// place, a copy of the same destination shape from that scratch area, which has the same
// write bursts, bytes and record (the specification: a fill is written as a copy's
// destination). So the memory scoreboard checks every write burst and byte against the
// formula, the completion scoreboard every record, and check_copied() every destination
// byte after the test. fill_smoke: on two MM2MM channels, fills of the three modes (1-D, 3-D
// with strides, unaligned heads and tails, a 4 KB crossing, a keyhole destination, a
// source address beyond the address space, which a fill ignores) mixed with copies on the
// same channel (the ordering of fills and copies), and the early codes (FILL_MODE 3 and a
// fill on an MM2S channel: DESC_FORMAT; zero X_LEN: INTERNAL; destination beyond the
// address space: WR_DECODE). fill_perf_smoke: one 64 KiB fill at 40-cycle write latency,
// W beats per cycle from the first AW to the last B (at least 0.9 in chiplet-io; logged in
// link-bringup). fill_drain_smoke: DRAIN of a channel in mid-fill (a fill of 32 bursts, a
// fill and a copy behind it, write latency 300) once four of its bursts are on the bus: the
// bursts on the bus finish, STOPPED with nothing outstanding, no record, fewer bursts than
// the fill's plan and nothing after STOPPED; a fill on another channel posted after the
// drain completes; an abort ends the case and a fill and a copy of the channel complete.
// fill_egress_smoke: a 64 KiB egress transfer at read latency 100 (8 KiB in link-bringup)
// on one channel while two 64 KiB fills run on another (write latency 40): the egress
// figure of perf_egress (first to last beat at most beats + 2 cycles, chiplet-io; logged in
// link-bringup). fill_mix_smoke: fills and copies of a latency-class MM2MM channel, among
// them fills whose second destination burst gets SLVERR and whose first gets DECERR
// (WR_SLAVE, WR_DECODE, the later bursts still written), beside fills and copies of a bulk
// MM2MM channel and S2MM packets of a third channel (where the configuration has them).
class ut_test_fill_smoke extends ut_test_mm2mm_base;
  local bit perf;
  local bit drain_case;
  local bit egress_case;
  local bit mix_case;
  local longint unsigned scratch_next[NUM_CH];
  local longint unsigned dst_next[NUM_CH];
  local ut_desc ok_descs[$];  // the model's copies of the fills and copies that complete OK
  ut_test_perf_copy_mon cmon;

  function new(ut_env env, string name);
    super.new(env, name);
    perf            = (name == "fill_perf_smoke");
    drain_case      = (name == "fill_drain_smoke");
    egress_case     = (name == "fill_egress_smoke");
    mix_case        = (name == "fill_mix_smoke");
    watchdog_cycles = 400000;
    cmon            = new();
    env.mport.add_observer(cmon);
  endfunction

  // Byte k of a fill (specification: fill descriptors).
  static function byte unsigned fill_byte(int mode, logic [63:0] pat, longint unsigned k);
    logic [31:0] w;
    int          j;
    case (mode)
      1: begin
        j = int'(k % 8);
        return pat[8*j+:8];
      end
      2: begin
        w = pat[31:0] + 32'(k / 4);
        j = int'(k % 4);
        return w[8*j+:8];
      end
      default: return pat[7:0];
    endcase
  endfunction

  // A fresh destination area of channel c (n bytes and a margin).
  local function longint unsigned next_dst(int c, longint unsigned n);
    longint unsigned a;
    a           = cp_dst(c) + dst_next[c];
    dst_next[c] = dst_next[c] + ((n + 64'h2000) & ~64'hFFF);
    return a;
  endfunction

  // Post a fill of channel c: shape and destination from d (its source fields ignored and
  // replaced by src_field), mode, pattern; expected code err. Returns the expectation.
  local task post_fill(input int c, input ut_desc d, input int mode, input logic [63:0] pat,
                       input err_e err, input longint unsigned src_field, output ut_exp_desc e);
    ut_desc          dm;  // what the model predicts: a copy from the scratch area
    ut_desc          df;  // what the ring holds
    longint unsigned n;
    longint unsigned s;
    longint unsigned a;
    int              idx;
    bit              ph;
    byte unsigned    b1;
    n               = d.nbytes();
    s               = cp_src(c) + 64'h40_0000 + scratch_next[c];
    scratch_next[c] = scratch_next[c] + ((n + 64'h1000) & ~64'hFFF);
    for (longint unsigned k = 0; k < n; k++) env.mem.write_byte(s + k, fill_byte(mode, pat, k));
    dm              = d.copy();
    dm.user_tag     = 32'hF000_0000 | (32'(c) << 20) | 32'(env.sw.posted[c]);
    dm.src_addr     = s;
    dm.src_keyhole  = 1'b0;
    dm.src_y_stride = int'(d.x_len);
    dm.src_z_stride = int'(d.x_len) * int'(d.y_count);
    // a reserved opcode stands for the early DESC_FORMAT of a fill in the model's copy
    if (err == ERR_DESC_FORMAT) dm.opcode = 4'd15;
    df              = dm.copy();
    df.opcode       = OPCODE_FILL;
    df.src_addr     = src_field;
    df.src_y_stride = 0;
    df.src_z_stride = 0;
    ph              = env.sw.lap_phase(c, env.sw.prod[c]);
    env.sw.reserve(c, df, idx);
    a  = env.sw.ring_base[c] + 64 * longint'(idx);
    b1 = {2'b00, 2'(mode), OPCODE_FILL};
    env.mem.write_byte(a + 1, b1);
    env.mem.write_le(a + 48, longint'(pat), 8);
    env.mem.write_byte(a, (env.mem.read_byte(a) & 8'hFE) | 8'(ph));
    e = env.model.predict(c, idx, ph, dm);
    env.sw.posted[c]++;
    void'(ut_dv_report::check(
        e.err == err,
        $sformatf(
            "%s: fill on ch%0d: the model's copy predicts code %0d, the case %0d",
            name,
            c,
            e.err,
            err)
    ));
    if (err == ERR_OK) ok_descs.push_back(dm);
  endtask

  local task post_cp(input int c, input ut_desc d);
    ut_exp_desc e;
    post_copy(c, d, e);
    void'(expect_copy(e, d.nbytes(), ERR_OK, "copy"));
    ok_descs.push_back(e.d);
  endtask

  local task smoke();
    ut_exp_desc      e;
    ut_desc          d;
    longint unsigned top;
    int              nch;
    nch = (NUM_CH < 2) ? NUM_CH : 2;
    top = (64'h1 << ADDR_W);
    for (int c = 0; c < nch; c++) open_copy(c, 5);
    for (int c = 0; c < nch; c++) begin
      // copy, then fills of each mode, copies between them
      post_cp(c, ut_desc::make_copy(cp_src(c) + 64'h11, next_dst(c, 1000) + 64'h7, 1000));
      post_fill(c, ut_desc::make_copy(0, next_dst(c, 777) + 64'h3, 777), 0, 64'h5A, ERR_OK, 0, e);
      post_fill(c, ut_desc::make_copy(0, next_dst(c, 3000) + 64'd13, 100, 3, 2, 0, 0, 300, 1000), 1,
                64'h0807_0605_0403_0201, ERR_OK, 0, e);
      post_cp(c, ut_desc::make_copy(
              cp_src(c) + 64'h2000 + 64'd5, next_dst(c, 3000) + 64'd40, 64, 4, 2, 200, 900, 128, 600
              ));
      post_fill(c, ut_desc::make_copy(0, next_dst(c, 4200) + 64'hFC0 + 64'd61, 4096 + 17), 2,
                64'h1234_5678_FFFF_FFF0, ERR_OK, 0, e);
      post_cp(c, ut_desc::make_copy(cp_src(c) + 64'h5000, next_dst(c, 300), 300));
      // a keyhole destination (each lane keeps its last byte)
      d             = ut_desc::make_copy(0, next_dst(c, 64), 3 * DATA_BYTES + 5);
      d.dst_keyhole = 1'b1;
      post_fill(c, d, 1, 64'hF1E2_D3C4_B5A6_9788, ERR_OK, 0, e);
      // the source fields are ignored: an address beyond the address space reads nothing
      post_fill(c, ut_desc::make_copy(0, next_dst(c, 500) + 64'd9, 500), 0, 64'hC3, ERR_OK,
                top - 64'd100, e);
      // early codes: no bus access
      post_fill(c, ut_desc::make_copy(0, next_dst(c, 64), 64), 3, 64'h77, ERR_DESC_FORMAT, 0, e);
      post_fill(c, ut_desc::make_copy(0, next_dst(c, 64), 0), 2, 64'h77, ERR_INTERNAL, 0, e);
      post_fill(c, ut_desc::make_copy(0, top - 64'd100, 200), 0, 64'h77, ERR_WR_DECODE, 0, e);
      // back-to-back fills and a copy after them
      post_fill(c, ut_desc::make_copy(0, next_dst(c, 2 * BURST_BYTES), 2 * BURST_BYTES), 2,
                64'h0000_0000_0000_0100, ERR_OK, 0, e);
      post_fill(c, ut_desc::make_copy(0, next_dst(c, 1), 1), 1, 64'hAB, ERR_OK, 0, e);
      post_cp(c, ut_desc::make_copy(cp_src(c) + 64'h7003, next_dst(c, 2000) + 64'd1, 2000));
      env.sw.ring(c);
    end
    // a fill on an MM2S channel: DESC_FORMAT
    if (NUM_CH > 2) begin
      open_chan(2, 4);
      post_fill(2, ut_desc::make_copy(0, next_dst(2, 64), 64), 0, 64'h11, ERR_DESC_FORMAT, 0, e);
      env.sw.ring(2);
    end
    finish_and_check(300000);
    foreach (ok_descs[i]) void'(check_copied(ok_descs[i], $sformatf("descriptor %0d", i)));
  endtask

  local task perf_run();
    ut_exp_desc      e;
    bit              done;
    longint unsigned span;
    int              pm;
    env.mcfg.wr_latency = 40;
    env.mcfg.rd_latency = 40;
    open_copy(0, 4);
    cmon.clear_chan(0);
    post_fill(0, ut_desc::make_copy(0, next_dst(0, 65536), 65536), 2, 64'h0000_0000_AB00_0000,
              ERR_OK, 0, e);
    env.sw.ring(0);
    env.sw.wait_records(0, 1, 200000, done);
    void'(ut_dv_report::check(done, $sformatf("%s: no record of the 64 KiB fill", name)));
    env.wait_cycles(20);
    span = (cmon.b_count[0] == 0) ? 0 : cmon.last_b[0] - cmon.first_aw[0] + 1;
    pm   = (span == 0) ? 0 : int'(64'(cmon.wr_beats[0]) * 1000 / span);
    ut_dv_report::info($sformatf(
                       {
                         "perf: fill of 64 KiB at write latency 40: %0d write beats in %0d ",
                         "cycles (first AW to last B): %0d.%03d write beats per cycle"
                       },
                       cmon.wr_beats[0],
                       span,
                       pm / 1000,
                       pm % 1000
                       ));
    void'(ut_dv_report::check(
        cmon.rd_beats[0] == 0 && 64'(cmon.wr_beats[0]) == 64'(65536 / DATA_BYTES),
        $sformatf(
            "%s: %0d read and %0d write beats, expected 0 and %0d",
            name,
            cmon.rd_beats[0],
            cmon.wr_beats[0],
            65536 / DATA_BYTES)
    ));
    if (CFG_NAME == "chiplet-io") begin
      void'(ut_dv_report::check(
          span > 0 && 10 * 64'(cmon.wr_beats[0]) >= 9 * span,
          $sformatf(
              "%s: %0d.%03d write beats per cycle (target 0.9)", name, pm / 1000, pm % 1000)
      ));
    end
    finish_and_check(100000);
    foreach (ok_descs[i]) void'(check_copied(ok_descs[i], $sformatf("descriptor %0d", i)));
  endtask

  local task drain_run();
    ut_exp_desc e;
    ut_exp_desc first;
    int         b;
    int         w0;
    int         ws;
    b                   = (NUM_CH > 1) ? 1 : 0;
    env.mcfg.wr_latency = 300;
    open_copy(0, 4);
    if (b != 0) open_copy(b, 4);
    w0 = wr_bursts(0);
    post_fill(0, ut_desc::make_copy(0, next_dst(0, 32 * BURST_BYTES) + 64'd1, 32 * BURST_BYTES), 2,
              64'h0000_0000_0000_0010, ERR_OK, 0, first);
    void'(ok_descs.pop_back());  // drained: its bytes are not all written
    post_fill(0, ut_desc::make_copy(0, next_dst(0, BURST_BYTES), BURST_BYTES), 1,
              64'h1111_2222_3333_4444, ERR_OK, 0, e);
    void'(ok_descs.pop_back());
    post_copy(0, ut_desc::make_copy(cp_src(0) + 64'h3000, next_dst(0, 300) + 64'd9, 300), e);
    env.sw.ring(0);
    wait_wr_bursts(0, w0 + 4, 40000);
    void'(ut_dv_report::check(
        env.mport.outstanding() > 0,
        $sformatf(
            "%s: no data-port burst outstanding at the drain", name)
    ));
    env.sw.drain(0);
    if (b != 0) begin
      post_fill(b, ut_desc::make_copy(0, next_dst(b, 2 * BURST_BYTES) + 64'd6, 2 * BURST_BYTES + 5),
                0, 64'h9D, ERR_OK, 0, e);
      env.sw.ring(b);
    end
    expect_stopped(0, 60000);
    ws = wr_bursts(0);
    void'(ut_dv_report::check(
        env.mem_sb.done_q[0].size() == 0 && env.mon.inflight[0] == 0,
        $sformatf(
            "%s: STOPPED with %0d writes and %0d reads of the channel outstanding",
            name,
            env.mem_sb.done_q[0].size(),
            env.mon.inflight[0])
    ));
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == 0, $sformatf("%s: a record of the drained channel", name)
    ));
    void'(ut_dv_report::check(
        ws - w0 >= 4 && ws - w0 < first.bursts.size(),
        $sformatf(
            "%s: %0d write bursts of the fill's %0d, expected a cut",
            name,
            ws - w0,
            first.bursts.size())
    ));
    if (b != 0) expect_records(b, 1);
    env.wait_cycles(500);
    void'(ut_dv_report::check(
        wr_bursts(0) == ws, $sformatf("%s: a write burst of the channel after STOPPED", name)
    ));
    env.flush_chan(0);
    abort_and_restart(0);
    post_fill(0, ut_desc::make_copy(0, next_dst(0, 3 * BURST_BYTES) + 64'd3, 3 * BURST_BYTES), 2,
              64'h0000_0000_7000_0000, ERR_OK, 0, e);
    post_cp(0, ut_desc::make_copy(cp_src(0) + 64'h6000 + 64'd5, next_dst(0, 500) + 64'd11, 500));
    env.sw.ring(0);
    finish_and_check(100000);
    foreach (ok_descs[i]) void'(check_copied(ok_descs[i], $sformatf("descriptor %0d", i)));
  endtask

  local task egress_run();
    ut_exp_desc      e;
    longint unsigned nbytes;
    longint unsigned beats;
    longint unsigned span;
    nbytes              = (CFG_NAME == "chiplet-io") ? 64'h1_0000 : 64'h2000;
    beats               = nbytes / 64'(DATA_BYTES);
    env.mcfg.rd_latency = 100;
    env.mcfg.wr_latency = 40;
    env.sink.set_always();
    open_copy(0, 4);
    open_chan(1);
    for (int i = 0; i < 2; i++) begin
      post_fill(0, ut_desc::make_copy(0, next_dst(0, 65536), 65536), i, 64'h0102_0304_0506_0708,
                ERR_OK, 0, e);
    end
    env.sw.ring(0);
    post1(1, data_base(1) + 64'h10_0000, nbytes);
    env.sw.ring(1);
    finish_and_check(300000);
    span = env.sink.last_beat_cycle - env.sink.first_beat_cycle + 1;
    ut_dv_report::info($sformatf(
                       {
                         "perf: egress of %0d bytes at read latency 100 beside two 64 KiB ",
                         "fills: %0d beats in %0d cycles; the fills wrote %0d beats"
                       },
                       nbytes,
                       beats,
                       span,
                       cmon.wr_beats[0]
                       ));
    void'(ut_dv_report::check(
        env.sink.beats == int'(beats),
        $sformatf(
            "%s: %0d egress beats, expected %0d", name, env.sink.beats, beats)
    ));
    if (CFG_NAME == "chiplet-io") begin
      void'(ut_dv_report::check(
          span <= beats + 2,
          $sformatf(
              "%s: %0d cycles from the first to the last beat for %0d beats (target %s)",
              name,
              span,
              beats,
              "beats + 2")
      ));
    end
    foreach (ok_descs[i]) void'(check_copied(ok_descs[i], $sformatf("descriptor %0d", i)));
  endtask

  local task mix_run();
    ut_exp_desc      e;
    ut_rng           rng;
    longint unsigned a;
    longint unsigned bb;
    int              cb;
    int              cs;
    rng = new(env.seed, 4711);
    bb  = 64'(BURST_BYTES);
    cb  = (NUM_CH > 1) ? 1 : 0;  // bulk MM2MM channel
    cs  = (NUM_CH > 2) ? 2 : -1;  // S2MM channel
    open_copy(0, 5, 1'b1, 0, 1, 1'b1);
    if (cb != 0) open_copy(cb, 5);
    if (cs > 0) open_s2mm(cs);
    for (int i = 0; i < 3; i++) begin
      post_fill(0, ut_desc::make_copy(
                0, next_dst(0, 5 * BURST_BYTES) + 64'(i * 7), 3 * BURST_BYTES + 64'(i)), i,
                64'hDEAD_BEEF_0BAD_F00D, ERR_OK, 0, e);
      post_cp(0, ut_desc::make_copy(
              cp_src(
                  0
              ) + 64'h1_0000 * longint'(i) + 64'd3,
              next_dst(
                  0, 2 * BURST_BYTES
              ) + 64'd5,
              2 * BURST_BYTES
              ));
      if (cb != 0) begin
        post_cp(cb, ut_desc::make_copy(
                cp_src(
                    cb
                ) + 64'h1_0000 * longint'(i) + 64'd1,
                next_dst(
                    cb, 4 * BURST_BYTES
                ) + 64'd2,
                4 * BURST_BYTES
                ));
        post_fill(cb, ut_desc::make_copy(
                  0, next_dst(cb, 4 * BURST_BYTES) + 64'd30, 4 * BURST_BYTES - 3), 2 - i,
                  64'h0000_0000_0000_00E7, ERR_OK, 0, e);
      end
    end
    // write errors: SLVERR in the second destination burst, DECERR in the first
    a = next_dst(0, 4 * BURST_BYTES);
    env.mcfg.add_range(a + bb + 64'd12, a + bb + 64'd12, AXI_RESP_SLVERR, 1'b0, 1'b1);
    post_fill(0, ut_desc::make_copy(0, a, 4 * BURST_BYTES), 1, 64'h0123_4567_89AB_CDEF,
              ERR_WR_SLAVE, 0, e);
    a = next_dst(0, 4 * BURST_BYTES);
    env.mcfg.add_range(a + 64'd3, a + 64'd3, AXI_RESP_DECERR, 1'b0, 1'b1);
    post_fill(0, ut_desc::make_copy(0, a, 3 * BURST_BYTES), 2, 64'h0000_0000_FFFF_FFFE,
              ERR_WR_DECODE, 0, e);
    post_cp(0, ut_desc::make_copy(cp_src(0) + 64'h8_0000, next_dst(0, 1000) + 64'd1, 1000));
    env.sw.ring(0);
    if (cb != 0) env.sw.ring(cb);
    if (cs > 0) begin
      for (int i = 0; i < 3; i++) begin
        post_rx(cs, dst_base(cs) + 64'h1_0000 * longint'(i) + 64'd5, 3000, e);
      end
      env.sw.ring(cs);
      for (int i = 0; i < 3; i++) void'(send_bytes(cs, 3000, rng));
    end
    finish_and_check(300000);
    foreach (ok_descs[i]) void'(check_copied(ok_descs[i], $sformatf("descriptor %0d", i)));
  endtask

  virtual task body();
    if (perf) perf_run();
    else if (mix_case) mix_run();
    else if (egress_case) egress_run();
    else if (drain_case) drain_run();
    else smoke();
  endtask
endclass
