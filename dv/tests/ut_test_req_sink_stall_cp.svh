// req_sink_stall_cp (requirement test case with copy and S2MM traffic): the stream sink
// stalls for thousands of cycles while reads are outstanding, beside copies and S2MM
// writes. Channel 0 moves a 64-burst transfer (more than the landing buffer); the sink
// stops after 10 beats for 8000 cycles. chiplet-io: channels 1 and 2 copy (up to four
// bursts each, topped up) and channel 3 receives S2MM packets; link-bringup: channel 1
// copies. Checked: RREADY never low while RVALID is high, read bursts in flight within the
// engine's limit, no read burst of channel 0 in the last 900 cycles of the stall once the
// egress pool is full, not all 64 issued during the stall; the copy channels go on during
// the stall (read beats, write beats and records in its last 900 cycles: the copy path
// does not wait for the stalled sink); when the sink resumes everything completes intact
// (model, scoreboards, the bench's copy check).
class ut_test_req_sink_stall_cp extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "req_sink_stall_cp");
    watchdog_cycles = 300000;
  endfunction

  local function int sum(int v[NUM_CH], bit [NUM_CH-1:0] m);
    int n;
    n = 0;
    for (int c = 0; c < NUM_CH; c++) if (m[c]) n += v[c];
    return n;
  endfunction

  local function int records(bit [NUM_CH-1:0] m);
    int n;
    n = 0;
    for (int c = 0; c < NUM_CH; c++) if (m[c]) n += env.cpl_sb.records[c];
    return n;
  endfunction

  virtual task body();
    longint unsigned              t0;
    int                           bursts_mid;
    bit              [NUM_CH-1:0] m_copy;
    int                           crd;
    int                           cwr;
    int                           crec;
    env.mcfg.rd_latency = 30;
    env.mcfg.wr_latency = 30;
    env.mcfg.reorder    = 1'b1;
    m_copy              = '0;
    open_chan(0);
    for (int c = 1; c < NUM_CH && c <= 2; c++) begin
      open_copy(c, 4);
      bg_copy.push_back(c);
      m_copy[c] = 1'b1;
    end
    if (NUM_CH > 3) begin
      open_s2mm(3, 4);
      bg_s2mm.push_back(3);
    end
    topup();
    env.sink.stall_before_beat(10, 8000);
    post1(0, data_base(0) + 64'h10_0000 + 64'd7, 64'(64 * BURST_BYTES));
    env.sw.ring(0);
    t0 = env.now();
    while (env.sink.beats < 10 && env.now() - t0 < 20000) wait_topup(4, 4);
    wait_topup(5000);
    bursts_mid = env.mport.stats.rd_bursts_per_id[0];
    crd        = sum(cmon.rd_beats, m_copy);
    cwr        = sum(cmon.wr_beats, m_copy);
    crec       = records(m_copy);
    wait_topup(900);
    void'(ut_dv_report::check(
        env.sink.beats == 10,
        $sformatf(
            "%s: %0d beats taken during the stall", name, env.sink.beats)
    ));
    void'(ut_dv_report::check(
        env.mport.stats.rd_bursts_per_id[0] == bursts_mid,
        $sformatf(
            "%s: %0d read bursts of ch0 issued in the last 900 cycles of the stall",
            name,
            env.mport.stats.rd_bursts_per_id[0] - bursts_mid)
    ));
    void'(ut_dv_report::check(
        env.mport.stats.rvalid_wait_cycles == 0, $sformatf("%s: RVALID waited for RREADY", name)
    ));
    void'(ut_dv_report::check(
        env.mport.stats.rd_inflight_max <= RD_BURSTS,
        $sformatf(
            "%s: %0d read bursts in flight, limit %0d",
            name,
            env.mport.stats.rd_inflight_max,
            RD_BURSTS)
    ));
    void'(ut_dv_report::check(
        bursts_mid < 64,
        $sformatf(
            "%s: all %0d bursts of ch0 issued while the sink stalled", name, bursts_mid)
    ));
    ut_dv_report::info($sformatf(
                       {
                         "%s: %0d bursts of ch0 issued before the buffer filled; in the last 900 ",
                         "cycles of the stall the copies read %0d and wrote %0d beats, %0d records"
                       },
                       name,
                       bursts_mid,
                       sum(
                           cmon.rd_beats, m_copy
                       ) - crd,
                       sum(
                           cmon.wr_beats, m_copy
                       ) - cwr,
                       records(
                           m_copy
                       ) - crec
                       ));
    void'(ut_dv_report::check(
        sum(
            cmon.rd_beats, m_copy
        ) > crd && sum(
            cmon.wr_beats, m_copy
        ) > cwr && records(
            m_copy
        ) > crec,
        $sformatf(
            {
              "%s: the copies stopped while the sink stalled (%0d ",
              "read, %0d write beats, %0d records)"
            },
            name,
            sum(
                cmon.rd_beats, m_copy
            ) - crd,
            sum(
                cmon.wr_beats, m_copy
            ) - cwr,
            records(
                m_copy
            ) - crec)
    ));
    finish_copies(100000);
  endtask
endclass
