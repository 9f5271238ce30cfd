// mm2s_aligned: transfers at aligned addresses of 1 byte, one beat, one burst and 3.5
// bursts on one channel; bytes, TKEEP and TLAST byte for byte against the model, one
// record per descriptor; the data port reads exactly the words of each buffer (read beats
// counted against the words computed here).
class ut_test_mm2s_aligned extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_aligned");
    watchdog_cycles = 80000;
  endfunction

  virtual task body();
    longint unsigned lens  [$];
    longint unsigned a;
    int              words;
    lens = '{64'd1, 64'(DATA_BYTES), 64'(BURST_BYTES), 64'(7 * BURST_BYTES / 2)};
    open_chan(0);
    a     = data_base(0);
    words = 0;
    foreach (lens[i]) begin
      post1(0, a + 64'(i) * 64'h1_0000, lens[i]);
      words += int'((lens[i] + 64'(DATA_BYTES) - 1) / 64'(DATA_BYTES));
    end
    env.sw.ring(0);
    finish_and_check(40000);
    void'(ut_dv_report::check(
        env.mport.stats.rd_beats == words,
        $sformatf(
            "mm2s_aligned: %0d read beats, the buffers hold %0d words",
            env.mport.stats.rd_beats,
            words)
    ));
  endtask
endclass
