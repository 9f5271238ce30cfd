// s2mm_tdest_range: ingress packets that name no S2MM channel are accepted whole and
// discarded, and set GERR.IN_ROUTE (RW1C): a TDEST at or above the channel count (link-
// bringup: 2 and 15), a running MM2S channel, a stopped channel of the reset direction and
// an MM2MM channel. Nothing is written, the stream does not stall, the S2MM channel's
// packets before and after them land in its buffers; GERR clears on a write of 1 and is
// set again by the next misrouted packet.
class ut_test_s2mm_tdest_range extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_tdest_range");
    watchdog_cycles = 200000;
  endfunction

  // Send one misrouted packet of n bytes to TDEST t; GERR.IN_ROUTE must be set, then clear.
  local task misroute(int t, int n, ut_rng rng);
    logic [31:0] v;
    void'(send_bytes(t, n, rng));
    wait_src_idle(5000);
    env.wait_cycles(10);
    env.sw.gerr(v);
    void'(ut_dv_report::check(
        v[GERR_IN_ROUTE], $sformatf("s2mm_tdest_range: TDEST %0d did not set GERR.IN_ROUTE", t)
    ));
    env.sw.clear_gerr(32'h1 << GERR_IN_ROUTE);
    env.sw.gerr(v);
    void'(ut_dv_report::check(
        !v[GERR_IN_ROUTE], $sformatf("s2mm_tdest_range: GERR.IN_ROUTE not cleared (TDEST %0d)", t)
    ));
  endtask

  virtual task body();
    ut_rng             rng;
    ut_exp_desc        e;
    logic       [31:0] v;
    int                s;  // the S2MM channel
    int                tl                     [$];
    rng = new(env.seed, 909);
    s   = (NUM_CH > 2) ? 3 : 0;
    open_s2mm(s, 4);
    env.sw.gerr(v);
    void'(ut_dv_report::check(
        !v[GERR_IN_ROUTE], "s2mm_tdest_range: GERR.IN_ROUTE set after reset"
    ));
    for (int i = 0; i < 5; i++)
      post_rx(s, dst_base(s) + 64'(i) * 64'h1000 + 64'(i), 64'(BURST_BYTES), e);
    env.sw.ring(s);
    void'(send_bytes(s, BURST_BYTES / 2, rng));
    // a running MM2S channel, a stopped one, beyond the channels, an MM2MM channel
    open_chan(1, 4);
    tl = '{1};
    if (NUM_CH > 2) begin
      env.sw.setup_chan(2, 4, 1'b1, 0, 1, 1'b0, -1, -1, DIR_MM2MM);
      tl.push_back(2);
      tl.push_back(NUM_CH - 1);
    end else begin
      tl.push_back(2);
      tl.push_back(15);
    end
    foreach (tl[i]) begin
      misroute(tl[i], 3 * DATA_BYTES + 1, rng);
      void'(send_bytes(s, DATA_BYTES + i, rng));
    end
    misroute(tl[0], 1, rng);
    void'(send_bytes(s, BURST_BYTES, rng));
    finish_and_check(50000);
    void'(ut_dv_report::check(
        env.model.route_errs == tl.size() + 1,
        $sformatf(
            "s2mm_tdest_range: %0d misrouted packets predicted", env.model.route_errs)
    ));
  endtask
endclass
