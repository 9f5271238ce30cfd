// cov_coal_hold: interrupt coalescing by count with the timer off while an interrupt stays
// pending for longer than the coalescing timer's range (2**16 core cycles): COAL_COUNT 4,
// COAL_TIMER 0; one IRQ-flagged descriptor, then 70,000 cycles with no completion, then
// three more flagged ones. Expected (the registers page: the timer off, the interrupt fires
// when the count reaches COAL_COUNT): no MSI before the fourth flagged record, exactly one
// after it (interrupt scoreboard, the model's count), to MSI_ADDR after the B of the
// records it covers.
class ut_test_cov_coal_hold extends ut_test_base;
  function new(ut_env env);
    super.new(env, "cov_coal_hold");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    ut_exp_desc e;
    bit         ok;
    env.sw.setup_chan(0, 4);
    env.sw.setup_irq(0, 1'b1, 1'b1, 4, 0, 32'h0C0A_1401);
    env.sw.start(0);
    post1e(0, data_base(0) + 64'h1000 + 64'd3, 64'(DATA_BYTES + 7), 1'b1, 1'b1, 1'b1, e);
    env.sw.ring(0);
    env.wait_quiet(20000, ok);
    env.wait_cycles(70000);
    void'(ut_dv_report::check(
        ok && env.irq_sb.msi_seen[0] == 0,
        $sformatf(
            "%s: %0d MSI writes after one flagged record (count 4, timer off)",
            name,
            env.irq_sb.msi_seen[0])
    ));
    for (int i = 1; i < 4; i++) begin
      post1e(0, data_base(0) + 64'(i + 1) * 64'h1000 + 64'(i), 64'(2 * DATA_BYTES + i), 1'b1, 1'b1,
             1'b1, e);
    end
    env.sw.ring(0);
    finish_and_check(20000);
    void'(ut_dv_report::check(
        env.irq_sb.msi_seen[0] == 1 && env.model.ch[0].msi_expected == 1,
        $sformatf(
            "%s: %0d MSI writes after four flagged records, expected 1 (model %0d)",
            name,
            env.irq_sb.msi_seen[0],
            env.model.ch[0].msi_expected)
    ));
  endtask
endclass
