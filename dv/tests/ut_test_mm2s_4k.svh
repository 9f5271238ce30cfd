// mm2s_4k: transfers that start shortly before a 4 KB boundary (1 byte, a word, a burst
// and a few bytes before it) and span one to three boundaries; the memory model and the
// bound checker check every burst against 4 KB and the burst length.
class ut_test_mm2s_4k extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_4k");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    longint unsigned lead[$];
    longint unsigned lens[$];
    longint unsigned a;
    int              n;
    lead = '{64'd1, 64'(DATA_BYTES - 1), 64'(DATA_BYTES), 64'(BURST_BYTES + 3)};
    lens = '{64'd2, 64'd4200, 64'd8200, 64'd12300};
    open_chan(0, 5);
    n = 0;
    foreach (lead[i]) begin
      foreach (lens[j]) begin
        a = data_base(0) + 64'(n + 1) * 64'h4000 - lead[i];
        post1(0, a, lens[j]);
        n++;
      end
    end
    env.sw.ring(0);
    finish_and_check(180000);
  endtask
endclass
