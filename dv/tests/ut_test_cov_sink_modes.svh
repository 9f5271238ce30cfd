// cov_sink_modes: egress beats that waited for TREADY under each mode of the sink, for the
// crosses of mode and wait that the other tests leave out. The sink's mode is the one in
// force when a beat is accepted, so a wait under "always ready" or "percent" is a beat that
// waited while the sink was held low and was then accepted after the sink went back to that
// mode; "before beat" stalls the k-th beat; "held low" is a beat accepted in the cycle in
// which the sink is held low again (the mode changes after TREADY was driven high). Waits:
// short (1-3 cycles), mid (4-31), long (32-999) and thousands. Eight long packets on channel 0
// keep beats offered; its bytes and records are checked by the
// scoreboards. The test records the mode and wait of every accepted beat as sampled for
// coverage and fails unless each targeted pair was seen.
class ut_test_cov_sink_modes extends ut_test_base;
  int hits[4][5];  // [mode][wait class]
  int seen_beats;

  function new(ut_env env);
    super.new(env, "cov_sink_modes");
    watchdog_cycles = 300000;
  endfunction

  // Mode and wait class of every accepted beat, as the coverage sampled them.
  local task watch();
    forever begin
      @(env.sys.cb);
      #1ps;
      if (env.sink.beats != seen_beats) begin
        if (env.sink.beats == seen_beats + 1) begin
          hits[env.cov.sink_mode][env.cov.wait_cls]++;
        end else begin
          ut_dv_report::error(
              $sformatf("%s: %0d beats accepted in one cycle", name, env.sink.beats - seen_beats));
        end
        seen_beats = env.sink.beats;
      end
    end
  endtask

  // Stop the sink and wait until a beat is offered and waiting; ok = 0 on timeout.
  local task stop_at_beat(output bit ok);
    longint unsigned t0;
    env.sink.hold_low(0);
    t0 = env.now();
    ok = 1'b0;
    while (env.now() - t0 < 20000) begin
      @(env.sys.cb);
      #1ps;
      if (env.sink.beat_waiting()) begin
        ok = 1'b1;
        break;
      end
    end
    void'(ut_dv_report::check(ok, $sformatf("%s: no beat offered within 20000 cycles", name)));
  endtask

  // A beat waits about n cycles, then the sink returns to the mode it had before the hold.
  local task wait_then_release(int n);
    bit ok;
    stop_at_beat(ok);
    if (!ok) return;
    if (n > 1) env.wait_cycles(n - 1);
    env.sink.release_low();
    env.wait_cycles(20);
  endtask

  // A beat waits about n cycles and is accepted while the sink is held low again.
  local task accept_while_low(int n);
    bit ok;
    stop_at_beat(ok);
    if (!ok) return;
    if (n > 1) env.wait_cycles(n - 1);
    #1ps;
    env.sink.release_low();  // TREADY is driven high at the next edge
    @(env.sys.cb);
    #1ps;
    env.sink.hold_low(3);  // the beat is taken at the next edge, with the mode held low
    env.wait_cycles(6);
  endtask

  // A stall of n cycles before the third beat from now.
  local task stall_before(int n);
    env.sink.set_always();
    env.sink.stall_before_beat(3, n);
    env.wait_cycles(n + 12);
  endtask

  virtual task body();
    ut_exp_desc e;
    int         per_desc;
    int         wanted    [$] [2];
    string      mode_names[4];
    string      wait_names[5];
    mode_names = '{"always_ready", "percent", "held_low", "before_beat"};
    wait_names = '{"none", "short", "mid", "long", "thousands"};
    env.sink.set_always();
    open_chan(0, 5);
    fork
      watch();
    join_none
    // about 1,600 beats in eight packets
    per_desc = 200 * DATA_BYTES;
    for (int i = 0; i < 8; i++) begin
      post1(0, data_base(0) + 64'(i) * 64'h4_0000 + 64'(i * 3), 64'(per_desc));
    end
    env.sw.ring(0);
    // always ready after a wait
    env.sink.set_always();
    wait_then_release(2);
    wait_then_release(12);
    wait_then_release(1500);
    // percent after a wait of thousands
    env.sink.set_pct(60);
    wait_then_release(1500);
    // before beat: short, mid and long stalls
    stall_before(2);
    stall_before(12);
    stall_before(100);
    // held low when the beat is taken
    env.sink.set_always();
    accept_while_low(1);
    accept_while_low(12);
    accept_while_low(100);
    accept_while_low(1500);
    env.sink.set_always();
    finish_and_check(100000);
    wanted = '{
        '{0, 1},
        '{0, 2},
        '{0, 4},
        '{1, 4},
        '{3, 1},
        '{3, 2},
        '{3, 3},
        '{2, 1},
        '{2, 2},
        '{2, 3},
        '{2, 4}
    };
    foreach (wanted[i]) begin
      void'(ut_dv_report::check(
          hits[wanted[i][0]][wanted[i][1]] > 0,
          $sformatf(
              "%s: no beat accepted under %s with a %s wait",
              name,
              mode_names[wanted[i][0]],
              wait_names[wanted[i][1]])
      ));
    end
    for (int m = 0; m < 4; m++) begin
      ut_dv_report::info($sformatf(
                         "%s: %s: waits none/short/mid/long/thousands %0d/%0d/%0d/%0d/%0d",
                         name,
                         mode_names[m],
                         hits[m][0],
                         hits[m][1],
                         hits[m][2],
                         hits[m][3],
                         hits[m][4]
                         ));
    end
  endtask
endclass
