// drain_first_beat: a drain or an abort that reaches the core while the first beat of a
// packet is offered and held, or on the edge that accepts it, closes that packet with its
// own TID (specification: formats, channel states, DRAINING, "a packet of the channel left
// open on the stream is closed with one null beat: TKEEP zero, TLAST, its TID"; stream
// ports, TID of the null beat "the drained channel").
// Channels A and B are MM2S (chiplet-io 1 and 2, link-bringup 0 and 1). One iteration: A
// sends one whole packet and its TLAST beat is accepted; TREADY is then held low; B posts
// one packet of 8 bursts (SOP = EOP = 1) and rings; the test waits until B's first beat is
// offered (TVALID, TID B, TLAST 0, TKEEP all ones) with all of B's bursts read, then writes
// CTRL of B with DRAIN (part 1) or ABORT (part 2), and TREADY rises j core cycles after the
// first core cycle of that APB write's setup phase (PSEL high), j = 0 to 63, one iteration
// per j. The write is started at a known APB clock edge, so the test places the TREADY rise
// ahead of the write and measures from the bus afterwards that the setup phase and the rise
// came where intended.
// Where the command reaches the core is bounded by the register crossing (after the setup
// phase, before PREADY) and found from the port behaviour: while TREADY is high before the
// command arrives, further beats of B are offered and accepted; once it has arrived no data
// beat of B follows the held one. The sweep therefore has iterations with TREADY rising
// before the command (more than one data beat of B), the first one in which exactly one
// data beat of B is accepted (the command seen on the accepting edge of the first beat) and
// later ones (the command seen while the beat is held), and both kinds must occur in each
// part (logged: the first j of a single data beat, and the bounds from PSEL and PREADY).
// Checked in every iteration, from the egress port: after A's packet, the beats are B's
// data beats (at least the held first beat, TKEEP all ones, no TLAST) and then exactly one
// null beat (TKEEP 0, TLAST 1) with TID B, no beat of another TID in between and none after;
// A gets no null beat (no empty packet); B's accepted bytes are a prefix of its packet
// (egress scoreboard); B reaches STOPPED with no read burst outstanding; no record of the
// drained descriptor (completion scoreboard count, and CPL_IDX 0 after a drain); no packet
// of B left open; A's packet complete with its record. Between iterations B is aborted (from
// STOPPED after a drain) so its ring starts over, and restarted; the bench's stream checks,
// scoreboards and the bound checkers run throughout.
class ut_test_drain_first_beat extends ut_test_base;
  localparam int Sweep = 64;  // j = 0 .. Sweep - 1
  localparam int PktBursts = 8;  // bursts of B's packet
  // Core cycles per APB clock period; the setup phase is driven on the APB clock edge after
  // the one the test waits for, so PSEL is first seen at the (PclkCycles + 1)-th core
  // falling edge after it.
  localparam int PclkCycles = 5;
  localparam int PselAt = PclkCycles + 1;

  function new(ut_env env);
    super.new(env, "drain_first_beat");
    watchdog_cycles = 1500000;
  endfunction

  local int          ca;  // channel A: the packet before
  local int          cb;  // channel B: drained or aborted
  // accepted egress beats, in order
  local int          log_tid                              [$];
  local bit          log_null                             [$];
  local bit          log_last                             [$];
  // falling-edge counter from the APB clock edge before the write, and what it saw
  local bit          armed;
  local int          k;
  local int          release_at;
  local int          k_psel;
  local int          k_pready;
  local int          k_tready;
  local logic [15:0] ctrl_addr;

  // Every core falling edge: log the egress handshakes; while armed, count the edges,
  // release TREADY at release_at (the sink drives it high from the next rising edge on) and
  // note the first edges with PSEL of the CTRL write, with its PREADY and with TREADY high.
  local task watch();
    forever begin
      @(negedge env.eg_vif.clk);
      if (env.eg_vif.tvalid === 1'b1 && env.eg_vif.tready === 1'b1) begin
        log_tid.push_back(int'(env.eg_vif.tid));
        log_null.push_back(env.eg_vif.tkeep == '0);
        log_last.push_back(env.eg_vif.tlast === 1'b1);
      end
      if (!armed) continue;
      k++;
      if (k_psel < 0 && env.apb_vif.psel === 1'b1 && env.apb_vif.pwrite === 1'b1 &&
          env.apb_vif.paddr == ctrl_addr) begin
        k_psel = k;
      end
      if (k_psel >= 0 && k_pready < 0 && env.apb_vif.penable === 1'b1 &&
          env.apb_vif.pready === 1'b1) begin
        k_pready = k;
      end
      if (k_tready < 0 && env.eg_vif.tready === 1'b1) k_tready = k;
      if (k == release_at) env.sink.release_low();
    end
  endtask

  // B's first beat is offered and held: TVALID, TID B, TLAST 0, TKEEP all ones.
  local function bit first_beat_held();
    return env.sink.beat_waiting() && env.eg_vif.tvalid === 1'b1 && int'(env.eg_vif.tid) == cb &&
        env.eg_vif.tlast === 1'b0 && env.eg_vif.tkeep == '1;
  endfunction

  // One iteration; returns the number of B's data beats accepted (0 on a failure).
  local task iteration(input bit use_abort, input int j, input int it, output int n_data);
    string                  what;
    int                     ok_a;
    int                     beats_b0;
    int                     nulls_a0;
    int                     nulls_b0;
    int                     log0;
    int                     n_null;
    bit                     ok;
    bit                     seq_ok;
    longint unsigned        t0;
    logic            [31:0] v;
    what   = $sformatf("%s j=%0d", use_abort ? "abort" : "drain", j);
    n_data = 0;
    env.mon.clear();
    // A: one whole packet, its TLAST accepted
    env.sink.set_always();
    ok_a = env.eg_sb.pkts_ok[ca];
    post1(ca, data_base(ca) + 64'h2_0000 + 64'(it % 7) * 64'h1000 + 64'd5,
          64'(2 * BURST_BYTES + 13));
    env.sw.ring(ca);
    t0 = env.now();
    while (env.eg_sb.pkts_ok[ca] == ok_a && env.now() - t0 < 20000) env.wait_cycles(1);
    if (!ut_dv_report::check(
            env.eg_sb.pkts_ok[ca] == ok_a + 1,
            $sformatf(
                "%s: %s: ch%0d's packet did not leave", name, what, ca)
        )) begin
      return;
    end
    expect_records(ca, it + 1, 20000);
    // TREADY low; B posts its packet and rings
    env.sink.hold_low(0);
    beats_b0 = env.eg_sb.beats[cb];
    nulls_a0 = env.sink.null_closes[ca];
    nulls_b0 = env.sink.null_closes[cb];
    post1(cb, data_base(cb) + 64'h10_0000, 64'(PktBursts * BURST_BYTES));
    env.sw.ring(cb);
    t0 = env.now();
    while (!(first_beat_held() && env.mon.data_ar[cb].size() >= PktBursts &&
             env.mon.inflight[cb] == 0) && env.now() - t0 < 20000) begin
      env.wait_cycles(1);
    end
    env.wait_cycles(20);
    if (!ut_dv_report::check(
            first_beat_held() && env.eg_sb.beats[cb] == beats_b0,
            $sformatf(
                "%s: %s: ch%0d's first beat is not offered and held (%0d bursts read)",
                name,
                what,
                cb,
                env.mon.data_ar[cb].size())
        )) begin
      return;
    end
    // the CTRL write starts on the APB clock edge after this one
    log0 = log_tid.size();
    @(env.apb_vif.mst_cb);
    k          = 0;
    k_psel     = -1;
    k_pready   = -1;
    k_tready   = -1;
    release_at = PselAt - 1 + j;
    armed      = 1'b1;
    if (use_abort) env.sw.abort(cb);
    else env.sw.drain(cb);
    expect_stopped(cb);
    env.wait_cycles(100);
    armed = 1'b0;
    void'(ut_dv_report::check(
        k_psel == PselAt && k_tready - k_psel == j,
        $sformatf(
            "%s: %s: stimulus: PSEL at edge %0d (expected %0d), TREADY high %0d cycles after it",
            name,
            what,
            k_psel,
            PselAt,
            k_tready - k_psel)
    ));
    // the beats since the write: B's data beats, then one null beat of B, nothing else
    n_null = 0;
    seq_ok = (log_tid.size() > log0);
    for (int i = log0; i < log_tid.size(); i++) begin
      if (log_tid[i] != cb) seq_ok = 1'b0;
      if (log_null[i]) begin
        n_null++;
        if (!log_last[i] || i != log_tid.size() - 1) seq_ok = 1'b0;
      end else begin
        n_data++;
        if (log_last[i]) seq_ok = 1'b0;
      end
    end
    if (n_data == 0 || n_null != 1) seq_ok = 1'b0;
    if (!ut_dv_report::check(
            seq_ok,
            $sformatf(
                {
                  "%s: %s: after ch%0d's packet the stream carried %0d beats (%0d data, %0d ",
                  "null; expected data beats of ch%0d and one null beat, TID %0d, TLAST)%s"
                },
                name,
                what,
                ca,
                log_tid.size() - log0,
                n_data,
                n_null,
                cb,
                cb,
                (log_tid.size() > log0) ? $sformatf(
                    "; last beat TID %0d null %0d TLAST %0d",
                    log_tid[log_tid.size()-1],
                    log_null[log_tid.size()-1],
                    log_last[log_tid.size()-1]
                ) : "")
        )) begin
      n_data = 0;
    end
    void'(ut_dv_report::check(
        env.sink.null_closes[ca] == nulls_a0 && env.sink.null_closes[cb] == nulls_b0 + 1,
        $sformatf(
            "%s: %s: null closes: ch%0d %0d (expected 0), ch%0d %0d (expected 1)",
            name,
            what,
            ca,
            env.sink.null_closes[ca] - nulls_a0,
            cb,
            env.sink.null_closes[cb] - nulls_b0)
    ));
    void'(ut_dv_report::check(
        env.cpl_sb.records[cb] == 0 && env.mon.inflight[cb] == 0,
        $sformatf(
            "%s: %s: ch%0d STOPPED with %0d records, %0d reads outstanding",
            name,
            what,
            cb,
            env.cpl_sb.records[cb],
            env.mon.inflight[cb])
    ));
    expect_no_open_packet(cb);
    if (use_abort) begin
      restart_after_abort(cb);
    end else begin
      expect_reg(env.sw.ch_reg(cb, CH_CPL_IDX), 32'h0, $sformatf("%s: CPL_IDX", what));
      abort_and_restart(cb);
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: %s: PSEL at edge %0d, PREADY at %0d, TREADY high at %0d: ",
                         "%0d data beats of ch%0d before its null beat"
                       },
                       name,
                       what,
                       k_psel,
                       k_pready,
                       k_tready,
                       n_data,
                       cb
                       ));
  endtask

  local task part(bit use_abort, ref int it);
    int    n_data;
    int    j_one;  // first j with one data beat: the command seen on the accepting edge
    int    n_before;
    string what;
    what     = use_abort ? "abort" : "drain";
    j_one    = -1;
    n_before = 0;
    for (int j = 0; j < Sweep; j++) begin
      iteration(use_abort, j, it, n_data);
      it++;
      if (n_data > 1) n_before++;
      if (n_data == 1 && j_one < 0) j_one = j;
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: %s: TREADY before the command reached the core in %0d ",
                         "iterations; first j with one data beat %0d"
                       },
                       name,
                       what,
                       n_before,
                       j_one
                       ));
    void'(ut_dv_report::check(
        n_before > 0 && j_one > 0 && j_one < Sweep - 1,
        $sformatf(
            {
              "%s: %s: the sweep does not straddle the command's arrival (%0d iterations ",
              "with TREADY before it, first single data beat at j=%0d)"
            },
            name,
            what,
            n_before,
            j_one)
    ));
  endtask

  virtual task body();
    int it;
    ca                  = (NUM_CH > 2) ? 1 : 0;
    cb                  = ca + 1;
    ctrl_addr           = env.sw.ch_reg(cb, CH_CTRL);
    env.mcfg.rd_latency = 20;
    open_chan(ca, 5);
    open_chan(cb, 4);
    fork
      watch();
    join_none
    it = 0;
    part(1'b0, it);
    part(1'b1, it);
    env.sink.set_always();
    finish_and_check(40000);
  endtask
endclass
