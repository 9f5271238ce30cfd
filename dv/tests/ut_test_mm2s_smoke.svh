// mm2s_smoke: one channel, three single-descriptor packets (one beat, one burst and a
// little more, one byte), aligned; egress bytes, TKEEP, TLAST and the records checked
// against the model.
class ut_test_mm2s_smoke extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_smoke");
    watchdog_cycles = 60000;
  endfunction

  virtual task body();
    longint unsigned a;
    a = data_base(0);
    open_chan(0);
    post1(0, a, 64'(DATA_BYTES));
    post1(0, a + 64'h1000, 64'(BURST_BYTES + 3));
    post1(0, a + 64'h2000, 1);
    env.sw.ring(0);
    finish_and_check(40000);
  endtask
endclass
