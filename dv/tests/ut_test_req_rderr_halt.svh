// req_rderr_halt (requirement test case): a read error hits the first descriptor of an open
// packet and is followed by a halt. Case 1, error-halt (CONT_ON_ERR clear): the record of
// the failing descriptor carries RD_SLAVE, the packet ends with TLAST on the last byte of
// the last accepted descriptor, the channel enters ERROR, STATUS.STOPPED rises, ERR_LOG
// holds the code and the ring index, IRQ_STATUS.ERR is set. Case 2 (CONT_ON_ERR set): RUN
// falls as soon as the failing beat has returned; the packet ends the same way and the
// channel stops. Each case ends with an abort and a clean packet.
class ut_test_req_rderr_halt extends ut_test_base;
  function new(ut_env env);
    super.new(env, "req_rderr_halt");
    watchdog_cycles = 300000;
  endfunction

  local task post_packet(longint unsigned a);
    longint unsigned addrs[$];
    longint unsigned lens [$];
    for (int i = 0; i < PREFETCH; i++) begin
      addrs.push_back(a + 64'(i) * 64'h1000 + 64'(3 * i));
      lens.push_back(64'(2 * BURST_BYTES + 5));
    end
    post_chain(0, addrs, lens);
  endtask

  virtual task body();
    longint unsigned        a;
    longint unsigned        t0;
    chan_state_e            st;
    bit                     stopped;
    bit                     busy;
    logic            [31:0] v;
    env.mcfg.rd_latency = 60;
    // case 1: error-halt
    a                   = data_base(0) + 64'h10_0000;
    env.mcfg.add_range(a + 64'(DATA_BYTES), a + 64'(2 * DATA_BYTES) - 1, AXI_RESP_SLVERR);
    env.sw.setup_chan(0, 4, 1'b0);
    env.sw.setup_irq(0, 1'b1, 1'b0);
    env.sw.start(0);
    post_packet(a);
    env.sw.ring(0);
    expect_stopped(0, 60000);
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_ERROR,
        $sformatf(
            "req_rderr_halt: state %s after the read error, expected ERROR", st.name())
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[ERR_LOG_VALID] && v[3:0] == 4'(ERR_RD_SLAVE) && v[31:16] == 0,
        $sformatf(
            "req_rderr_halt: ERR_LOG 0x%08h, expected %s", v, "RD_SLAVE at index 0")
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_IRQ_STATUS), v);
    void'(ut_dv_report::check(
        v[IRQ_STATUS_ERR], $sformatf("req_rderr_halt: IRQ_STATUS 0x%08h without ERR", v)
    ));
    void'(ut_dv_report::check(env.sys.irq === 1'b1, "req_rderr_halt: irq line low in ERROR"));
    void'(ut_dv_report::check(
        env.mport.outstanding() == 0, "req_rderr_halt: STOPPED with read bursts outstanding"
    ));
    env.wait_cycles(50);
    env.end_check();
    env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
    abort_and_restart(0);
    // case 2: continue on error, then RUN falls
    env.mcfg.ranges.delete();
    a = data_base(0) + 64'h20_0000;
    env.mcfg.add_range(a + 64'(DATA_BYTES), a + 64'(2 * DATA_BYTES) - 1, AXI_RESP_SLVERR);
    env.sw.halt(0);
    expect_stopped(0);
    env.flush_chan(0);
    env.sw.setup_chan(0, 4, 1'b1);
    env.sw.start(0);
    env.mon.clear();
    post_packet(a);
    env.sw.ring(0);
    t0 = env.now();
    while (env.mon.resp_count[AXI_RESP_SLVERR] == 0 && env.now() - t0 < 20000) begin
      env.wait_cycles(1);
    end
    env.sw.halt(0);
    expect_stopped(0);
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_STOPPED,
        $sformatf(
            "req_rderr_halt: state %s after the halt, expected STOPPED", st.name())
    ));
    env.wait_cycles(50);
    env.end_check();
    abort_and_restart(0);
    post1(0, data_base(0) + 64'h30_0000 + 64'd1, 64'(BURST_BYTES + 9));
    env.sw.ring(0);
    finish_and_check(20000);
  endtask
endclass
