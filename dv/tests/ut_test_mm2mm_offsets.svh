// mm2mm_offsets: every pair of source and destination lane offsets (DATA_BYTES x
// DATA_BYTES pairs), one copy per pair, spread over every channel; the length changes with
// the pair (1 byte to two words and a few bytes), so the copies end on every lane as
// well. Every destination burst against the plan, guard bands, records, and each
// destination against its source by the test.
class ut_test_mm2mm_offsets extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_offsets");
    watchdog_cycles = 900000;
  endfunction

  virtual task body();
    ut_exp_desc      es  [                 $];
    ut_exp_desc      e;
    longint unsigned len;
    longint unsigned slot[ut_cfg_pkg::NUM_CH];
    int              c;
    int              idx;
    int              w;
    int              n;
    w = DATA_BYTES;
    for (int k = 0; k < NUM_CH; k++) begin
      open_copy(k, 5);
      slot[k] = 0;
    end
    idx = 0;
    for (int so = 0; so < w; so++) begin
      for (int dof = 0; dof < w; dof++) begin
        c   = idx % NUM_CH;
        len = 64'(1 + ((so * 37 + dof * 11 + idx / NUM_CH) % (2 * w + 5)));
        post_copy1(c, cp_src(c) + slot[c] * 64'h400 + 64'(so), cp_dst(c
                   ) + slot[c] * 64'h400 + 64'(dof), len, e);
        es.push_back(e);
        slot[c]++;
        idx++;
        if (idx % (4 * NUM_CH) == 0) for (int k = 0; k < NUM_CH; k++) env.sw.ring(k);
      end
    end
    for (int k = 0; k < NUM_CH; k++) env.sw.ring(k);
    finish_and_check(600000);
    n = 0;
    for (int k = 0; k < NUM_CH; k++) n += env.cpl_sb.records[k];
    void'(ut_dv_report::check(
        n == es.size(), $sformatf("mm2mm_offsets: %0d records, expected %0d", n, es.size())
    ));
    foreach (es[i]) begin
      if (!check_copied(es[i].d, $sformatf("pair %0d", i))) break;
    end
  endtask
endclass
