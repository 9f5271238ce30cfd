// mm2s_early_errors: descriptors that fail an early check between good ones: zero X_LEN,
// zero Y_COUNT, zero Z_COUNT, a buffer one byte beyond the top of the address space, a
// reserved opcode; they get records with their code and 0 bytes and cause no burst
// (data-port reads counted against the good buffers' words), and the good transfers
// around them are unaffected.
// CONT_ON_ERR is set; the error log holds the first failing descriptor.
class ut_test_mm2s_early_errors extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_early_errors");
    watchdog_cycles = 100000;
  endfunction

  virtual task body();
    ut_desc                 d;
    ut_exp_desc             e;
    longint unsigned        a;
    longint unsigned        top;
    logic            [31:0] v;
    int                     words;
    open_chan(0, 5, 1'b1);
    a     = data_base(0) + 64'h11;
    top   = (64'h1 << ADDR_W) - 1;
    words = 0;
    for (int round = 0; round < 2; round++) begin
      post1(0, a, 100);
      words += int'((64'h11 % 64'(DATA_BYTES) + 100 + 64'(DATA_BYTES) - 1) / 64'(DATA_BYTES));
      post1(0, a, 0);
      post1(0, top - 64'd63, 64);
      words += int'(64 / DATA_BYTES);
      d         = ut_desc::make(a, 16);
      d.y_count = 0;
      env.sw.post(0, d, e);
      d         = ut_desc::make(a, 16);
      d.z_count = 0;
      env.sw.post(0, d, e);
      post1(0, top - 64'd63, 65);
      d        = ut_desc::make(a, 16);
      d.opcode = 4'd3;
      env.sw.post(0, d, e);
      post1(0, a + 64'h1000, 1);
      words += 1;
    end
    env.sw.ring(0);
    finish_and_check(80000);
    void'(ut_dv_report::check(
        env.mport.stats.rd_beats == words,
        $sformatf(
            "mm2s_early_errors: %0d read beats, the good buffers hold %0d words",
            env.mport.stats.rd_beats,
            words)
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[ERR_LOG_VALID] && v[3:0] == 4'(ERR_INTERNAL) && v[31:16] == 1,
        $sformatf(
            "mm2s_early_errors: ERR_LOG 0x%08h, expected %s", v, "INTERNAL at index 1")
    ));
  endtask
endclass
