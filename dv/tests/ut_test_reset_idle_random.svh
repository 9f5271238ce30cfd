// reset_idle_random: the engine comes out of reset from the random initial state of the
// seed (+verilator+rand+reset+2) with every assertion silent. The frame resets both
// domains and sets up the global registers; then IDLE_CYCLES core cycles without traffic:
// no burst on either AXI port, no egress beat, the level interrupt low, and every
// channel's STATUS at its reset value (STOPPED). Then one small MM2S transfer (an
// unaligned buffer of a few beats) shows the engine alive: bytes and record checked
// against the model. Its value is in many seeds (each a different initial state).
class ut_test_reset_idle_random extends ut_test_base;
  localparam int IDLE_CYCLES = 400;

  function new(ut_env env);
    super.new(env, "reset_idle_random");
    watchdog_cycles = 100000;
  endfunction

  virtual task body();
    bit irq_seen;
    irq_seen = 1'b0;
    for (int i = 0; i < IDLE_CYCLES; i++) begin
      env.wait_cycles(1);
      if (env.sys.cb.irq !== 1'b0) irq_seen = 1'b1;
    end
    void'(ut_dv_report::check(
        env.dport.stats.rd_bursts == 0 && env.dport.stats.wr_bursts == 0 &&
        env.mport.stats.rd_bursts == 0 && env.mport.stats.wr_bursts == 0,
        $sformatf(
            "%s: bursts after reset without traffic: desc %0d AR %0d AW, data %0d AR %0d AW",
            name,
            env.dport.stats.rd_bursts,
            env.dport.stats.wr_bursts,
            env.mport.stats.rd_bursts,
            env.mport.stats.wr_bursts)
    ));
    void'(ut_dv_report::check(
        env.sink.beats == 0,
        $sformatf(
            "%s: %0d egress beats after reset without traffic", name, env.sink.beats)
    ));
    void'(ut_dv_report::check(
        !irq_seen, $sformatf("%s: irq not low after reset without traffic", name)
    ));
    for (int c = 0; c < NUM_CH; c++) begin
      expect_reg(env.sw.ch_reg(c, CH_STATUS), 32'h0000_0008, $sformatf("ch%0d STATUS", c));
    end
    open_chan(0);
    post1(0, data_base(0) + 64'h1_0000 + 64'd13, 64'(3 * DATA_BYTES + 7));
    env.sw.ring(0);
    finish_and_check(40000);
  endtask
endclass
