// cov_lat_wr: the write buffer's latency reserve and the latency-class AW queue. Each share
// of the write buffer keeps its last WBUF_IN_LAT_SLOTS / WBUF_CP_LAT_SLOTS slots for the
// latency class, and a latency-class AW is loaded into the AW register ahead of the bulk AW
// queue (specification: write engine, latency reserve, AW queues and overtaking). Round 1:
// channel 1 is a bulk S2MM channel, channel 0 a latency-class S2MM channel; with AWREADY and
// WREADY held low, channel 1 receives as many one-burst packets into one-burst buffers as
// bulk bursts may hold of the ingress share (the share less its reserve), then channel 0
// as many as the reserve has slots, which must find them (the share is then full); then
// AWREADY and WREADY rise. Round 2 (both channels aborted and set up again): the same with
// one-burst copies, channel 1 bulk MM2MM and channel 0 latency-class MM2MM, on the copy
// share. Checked here: channel 0's first AW comes after at most one other AW from the
// release (the one in the AW register, presented before its slot was complete) and at
// least one bulk AW follows it (it overtook the bulk bursts that were waiting); the model's
// records (bytes, EOP, code) against the test's reading of each case, every copied byte at
// its destination; the scoreboards check all data and records. Needs two channels (both
// configurations have them).
class ut_test_cov_lat_wr extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "cov_lat_wr");
    watchdog_cycles = 400000;
  endfunction

  localparam int AwQueue = 1;  // AWs ahead of the latency-class AW: the one in the AW register
  localparam longint unsigned Bb = 64'(BURST_BYTES);

  local int aw_ids[$];  // AWID of each AW handshake while watching
  local bit watching;

  local task watch();
    forever begin
      @(negedge env.m_vif.clk);
      if (watching && env.m_vif.awvalid === 1'b1 && env.m_vif.awready === 1'b1) begin
        aw_ids.push_back(int'(env.m_vif.awid));
      end
    end
  endtask

  // Release AWREADY and WREADY, wait for every expectation and check channel 0's AW place.
  local task release_and_check(int r);
    int pos;
    int after;
    aw_ids.delete();
    watching              = 1'b1;
    env.mcfg.aw_stall_pct = 0;
    env.mcfg.w_stall_pct  = 0;
    finish_and_check(100000);
    watching = 1'b0;
    pos      = -1;
    after    = 0;
    foreach (aw_ids[i]) begin
      if (aw_ids[i] == 0 && pos < 0) pos = i;
      else if (pos >= 0 && aw_ids[i] != 0) after++;
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: round %0d: %0d AWs after the release, channel 0's is AW %0d, ",
                         "%0d bulk AWs follow it"
                       },
                       name,
                       r,
                       aw_ids.size(),
                       pos + 1,
                       after
                       ));
    void'(ut_dv_report::check(
        pos >= 0 && pos <= AwQueue && after >= 1,
        $sformatf(
            {
              "%s: round %0d: latency-class AW at position %0d (at most %0d before it), ",
              "%0d bulk AWs after it (at least 1)"
            },
            name,
            r,
            pos + 1,
            AwQueue,
            after)
    ));
  endtask

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    ut_exp_desc      es      [$];
    ut_desc          ds      [$];
    longint unsigned a;
    int              bulk_in;
    int              bulk_cp;
    rng     = new(env.seed, 5151);
    bulk_in = WBUF_IN_SLOTS - WBUF_IN_LAT_SLOTS;
    bulk_cp = WBUF_IN_SLOTS - WBUF_CP_LAT_SLOTS;
    fork
      watch();
    join_none
    // round 1: the ingress share
    env.sw.setup_chan(1, 5, 1'b1, 0, 1, 1'b0, -1, WBUF_IN_SLOTS, DIR_S2MM);
    env.sw.start(1);
    env.sw.setup_chan(0, 5, 1'b1, 0, 1, 1'b1, -1, WBUF_IN_SLOTS, DIR_S2MM);
    env.sw.start(0);
    env.mcfg.aw_stall_pct = 100;
    env.mcfg.w_stall_pct  = 100;
    for (int i = 0; i < bulk_in; i++) begin
      a = dst_base(1) + 64'(i) * 64'h1000;
      post_rx(1, a, Bb, e);
      es.push_back(e);
    end
    env.sw.ring(1);
    env.wait_cycles(300);
    for (int i = 0; i < bulk_in; i++) void'(send_bytes(1, BURST_BYTES, rng));
    foreach (es[i]) expect_wdesc(es[i], Bb, 1'b1, ERR_OK, $sformatf("round 1 ch1 buffer %0d", i));
    wait_src_idle(20000);
    env.wait_cycles(300);
    es.delete();
    for (int i = 0; i < WBUF_IN_LAT_SLOTS; i++) begin
      post_rx(0, dst_base(0) + 64'(i) * 64'h1000, Bb, e);
      es.push_back(e);
    end
    env.sw.ring(0);
    env.wait_cycles(300);
    for (int i = 0; i < WBUF_IN_LAT_SLOTS; i++) void'(send_bytes(0, BURST_BYTES, rng));
    foreach (es[i]) expect_wdesc(es[i], Bb, 1'b1, ERR_OK, $sformatf("round 1 ch0 buffer %0d", i));
    wait_src_idle(20000);
    env.wait_cycles(300);
    release_and_check(1);
    // round 2: the copy share
    for (int c = 0; c < 2; c++) begin
      env.sw.abort(c);
      expect_stopped(c);
      env.flush_chan(c);
    end
    open_copy(1, 5, 1'b1, 0, 1, 1'b0, -1, WBUF_IN_SLOTS);
    open_copy(0, 5, 1'b1, 0, 1, 1'b1, -1, WBUF_IN_SLOTS);
    env.mcfg.aw_stall_pct = 100;
    env.mcfg.w_stall_pct  = 100;
    for (int i = 0; i < bulk_cp; i++) begin
      post_copy1(1, cp_src(1) + 64'h20_0000 + 64'(i) * 64'h1000, cp_dst(1
                 ) + 64'h20_0000 + 64'(i) * 64'h1000, Bb, e);
      void'(expect_copy(e, Bb, ERR_OK, $sformatf("round 2 ch1 copy %0d", i)));
      ds.push_back(e.d);
    end
    env.sw.ring(1);
    env.wait_cycles(2000);
    for (int i = 0; i < WBUF_CP_LAT_SLOTS; i++) begin
      post_copy1(0, cp_src(0) + 64'h20_0000 + 64'(i) * 64'h1000, cp_dst(0
                 ) + 64'h20_0000 + 64'(i) * 64'h1000, Bb, e);
      void'(expect_copy(e, Bb, ERR_OK, $sformatf("round 2 ch0 copy %0d", i)));
      ds.push_back(e.d);
    end
    env.sw.ring(0);
    env.wait_cycles(2000);
    release_and_check(2);
    foreach (ds[i]) void'(check_copied(ds[i], $sformatf("round 2 copy %0d", i)));
  endtask
endclass
