// mm2mm_aligned: word-aligned copies of a beat, a burst, three bursts and 4 KB on two
// channels, and a chain of two copies (SOP 1 EOP 0, SOP 0 EOP 1): every destination burst
// is a full aligned burst of the plan with the source bytes (memory scoreboard), the guard
// band around each destination is unchanged, each record has the descriptor's bytes, its
// EOP flag and OK, after the last B; the destinations are also compared with the sources
// byte by byte by the test.
class ut_test_mm2mm_aligned extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_aligned");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    ut_exp_desc      es  [$];
    ut_exp_desc      e;
    ut_desc          d;
    longint unsigned lens[$];
    int              nch;
    int              n;
    nch  = (NUM_CH < 2) ? NUM_CH : 2;
    lens = '{64'(DATA_BYTES), 64'(BURST_BYTES), 64'(3 * BURST_BYTES), 64'd4096};
    for (int c = 0; c < nch; c++) open_copy(c, 4);
    for (int c = 0; c < nch; c++) begin
      foreach (lens[i]) begin
        post_copy1(c, cp_src(c) + 64'(i) * 64'h1_0000, cp_dst(c) + 64'(i) * 64'h1_0000, lens[i], e);
        void'(expect_copy(e, lens[i], ERR_OK, $sformatf("ch%0d copy %0d", c, i)));
        es.push_back(e);
      end
      // a chain: the records carry the descriptors' EOP flags
      d     = ut_desc::make_copy(cp_src(c) + 64'h8_0000, cp_dst(c) + 64'h8_0000, 64'(BURST_BYTES));
      d.eop = 1'b0;
      post_copy(c, d, e);
      es.push_back(e);
      d = ut_desc::make_copy(cp_src(c) + 64'h9_0000, cp_dst(c) + 64'h9_0000, 64'(2 * DATA_BYTES));
      d.sop = 1'b0;
      post_copy(c, d, e);
      void'(ut_dv_report::check(
          e.rec().eop == 1'b1 && es[es.size()-1].rec().eop == 1'b0,
          "mm2mm_aligned: record EOP of the chain is not the descriptors' flags"
      ));
      es.push_back(e);
      env.sw.ring(c);
    end
    finish_and_check(150000);
    n = 0;
    for (int c = 0; c < nch; c++) n += env.cpl_sb.records[c];
    void'(ut_dv_report::check(
        n == es.size(), $sformatf("mm2mm_aligned: %0d records, expected %0d", n, es.size())
    ));
    foreach (es[i]) void'(check_copied(es[i].d, $sformatf("copy %0d", i)));
  endtask
endclass
