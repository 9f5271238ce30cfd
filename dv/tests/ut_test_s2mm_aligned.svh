// s2mm_aligned: S2MM into word-aligned receive buffers of one beat, one burst, three bursts
// and 4 KB, on two channels, each filled exactly by one packet: every record has the
// buffer's bytes and EOP = 1, every write burst is a full, aligned burst of the plan (memory
// scoreboard: AWADDR, AWLEN, WSTRB all ones, data), the record comes after the last B.
class ut_test_s2mm_aligned extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_aligned");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    longint unsigned lens[$];
    int              nch;
    int              n;
    rng  = new(env.seed, 101);
    nch  = (NUM_CH < 2) ? NUM_CH : 2;
    lens = '{64'(DATA_BYTES), 64'(BURST_BYTES), 64'(3 * BURST_BYTES), 64'd4096};
    for (int c = 0; c < nch; c++) open_s2mm(c, 4);
    for (int c = 0; c < nch; c++) begin
      foreach (lens[i]) begin
        post_rx(c, dst_base(c) + 64'(i) * 64'h1_0000, lens[i], e);
        void'(send_bytes(c, int'(lens[i]), rng));
        expect_wdesc(e, lens[i], 1'b1, ERR_OK, $sformatf("ch%0d buffer %0d", c, i));
      end
      env.sw.ring(c);
    end
    finish_and_check(100000);
    n = 0;
    for (int c = 0; c < nch; c++) n += env.cpl_sb.records[c];
    void'(ut_dv_report::check(n == nch * lens.size(), $sformatf("s2mm_aligned: %0d records", n)));
  endtask
endclass
