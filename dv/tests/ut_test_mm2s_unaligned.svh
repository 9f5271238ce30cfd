// mm2s_unaligned: every start offset within a word combined with lengths from 1 byte to
// three words and a burst and a few bytes; the first byte leaves in lane 0, TKEEP of the
// last beat as the model says; the data port reads only the words that hold each buffer.
class ut_test_mm2s_unaligned extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_unaligned");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    longint unsigned lens  [$];
    longint unsigned a;
    longint unsigned off;
    int              words;
    int              n;
    lens = '{
        64'd1,
        64'd2,
        64'(DATA_BYTES - 1),
        64'(DATA_BYTES),
        64'(DATA_BYTES + 1),
        64'(2 * DATA_BYTES + 3),
        64'(3 * DATA_BYTES),
        64'(BURST_BYTES + 5)
    };
    open_chan(0, 6);
    words = 0;
    n     = 0;
    for (int o = 0; o < DATA_BYTES; o++) begin
      foreach (lens[i]) begin
        off = 64'(o);
        a   = data_base(0) + 64'(n) * 64'h400 + off;
        post1(0, a, lens[i]);
        words += int'((off + lens[i] + 64'(DATA_BYTES) - 1) / 64'(DATA_BYTES));
        n++;
        if (n % 16 == 0) env.sw.ring(0);
      end
    end
    env.sw.ring(0);
    finish_and_check(350000);
    void'(ut_dv_report::check(
        env.mport.stats.rd_beats == words,
        $sformatf(
            "mm2s_unaligned: %0d read beats, the buffers hold %0d words",
            env.mport.stats.rd_beats,
            words)
    ));
  endtask
endclass
