// ut_test_sel_fix: the tests of the release fixes (stream close, fetch recovery, egress
// bank phases, checker antecedents); create() returns the test named by +UT_TEST, or null.
class ut_test_sel_fix;
  static function ut_test_base create(string name, ut_env env);
    ut_test_drain_first_beat   t_drain_first_beat;
    ut_test_desc_rd_err_resume t_desc_rd_err_resume;
    ut_test_drain_chain_break  t_drain_chain_break;
    ut_test_wr_lat_ahead_s2mm  t_wr_lat_ahead_s2mm;
    ut_test_perf_egress_phases t_perf_egress_phases;
    ut_test_reset_idle_random  t_reset_idle_random;
    ut_test_ecc_cpl_crc        t_ecc_cpl_crc;
    ut_test_ecc_cpl_poison     t_ecc_cpl_poison;
    ut_test_ecc_wr_poison      t_ecc_wr_poison;
    if (name == "drain_first_beat") begin
      t_drain_first_beat = new(env);
      return t_drain_first_beat;
    end
    if (name == "desc_rd_err_resume") begin
      t_desc_rd_err_resume = new(env);
      return t_desc_rd_err_resume;
    end
    if (name == "drain_chain_break") begin
      t_drain_chain_break = new(env);
      return t_drain_chain_break;
    end
    if (name == "wr_lat_ahead_s2mm") begin
      t_wr_lat_ahead_s2mm = new(env);
      return t_wr_lat_ahead_s2mm;
    end
    if (name == "perf_egress_phases") begin
      t_perf_egress_phases = new(env);
      return t_perf_egress_phases;
    end
    if (name == "reset_idle_random") begin
      t_reset_idle_random = new(env);
      return t_reset_idle_random;
    end
    if (name == "ecc_cpl_crc") begin
      t_ecc_cpl_crc = new(env);
      return t_ecc_cpl_crc;
    end
    if (name == "ecc_cpl_poison") begin
      t_ecc_cpl_poison = new(env);
      return t_ecc_cpl_poison;
    end
    if (name == "ecc_wr_poison") begin
      t_ecc_wr_poison = new(env);
      return t_ecc_wr_poison;
    end
    return null;
  endfunction
endclass
