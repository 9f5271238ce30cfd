// stop_cpl_writes: STOPPED rises only when nothing of the channel is outstanding, also
// while its record and MSI writes wait for their write responses on the descriptor port.
// The descriptor port answers writes 400 cycles after their last W beat. One IRQ-flagged
// descriptor runs with MSI on and a coalescing count of 1; as soon as its record write is
// on the port the channel is halted, and STATUS is read again and again: while the port
// holds a write without its B both before and after a read of STATUS, that read must show
// STOPPED = 0. STOPPED then rises, the MSI has been written once, and the record is the
// model's.
class ut_test_stop_cpl_writes extends ut_test_base;
  localparam int BLat = 400;

  function new(ut_env env);
    super.new(env, "stop_cpl_writes");
    watchdog_cycles = 100000;
  endfunction

  virtual task body();
    ut_exp_desc  e;
    chan_state_e st;
    bit          stopped;
    bit          busy;
    bit          pend0;
    int          wr0;
    int          reads;
    int          t;
    env.dcfg.wr_latency = BLat;
    env.sw.setup_chan(0, 3);
    env.sw.setup_irq(0, 1'b1, 1'b1, 1, 0, 32'h5EED_0002);
    env.sw.start(0);
    wr0 = env.dport.stats.wr_bursts;
    post1e(0, data_base(0) + 64'h40, 64'(2 * DATA_BYTES + 3), 1'b1, 1'b1, 1'b1, e);
    env.sw.ring(0);
    t = 0;
    while (env.dport.stats.wr_bursts == wr0 && t < 20000) begin
      env.wait_cycles(1);
      t++;
    end
    void'(ut_dv_report::check(t < 20000, $sformatf("%s: no record write", name)));
    env.sw.halt(0);
    reads = 0;
    t     = 0;
    while ((env.dport.stats.wr_inflight > 0 || env.irq_sb.msi_seen[0] == 0) && t < 200) begin
      pend0 = env.dport.stats.wr_inflight > 0;
      env.sw.status(0, st, stopped, busy);
      if (pend0 && env.dport.stats.wr_inflight > 0) begin
        reads++;
        void'(ut_dv_report::check(
            !stopped, $sformatf("%s: STOPPED read while a completion write waits for its B", name)
        ));
      end
      t++;
    end
    void'(ut_dv_report::check(
        reads >= 2,
        $sformatf(
            "%s: %0d STATUS reads while a write was outstanding, expected >= 2", name, reads)
    ));
    expect_stopped(0, 20000);
    void'(ut_dv_report::check(
        env.irq_sb.msi_seen[0] == 1,
        $sformatf(
            "%s: %0d MSI writes, expected 1", name, env.irq_sb.msi_seen[0])
    ));
    finish_and_check(20000);
  endtask
endclass
