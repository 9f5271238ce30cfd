// ut_test_sel_fix: the tests of the release fixes (stream close, fetch recovery, egress
// bank phases, checker antecedents); create() returns the test named by +UT_TEST, or null.
class ut_test_sel_fix;
  static function ut_test_base create(string name, ut_env env);
    ut_test_drain_first_beat   t_drain_first_beat;
    ut_test_desc_rd_err_resume t_desc_rd_err_resume;
    ut_test_wr_lat_ahead_s2mm  t_wr_lat_ahead_s2mm;
    if (name == "drain_first_beat") begin
      t_drain_first_beat = new(env);
      return t_drain_first_beat;
    end
    if (name == "desc_rd_err_resume") begin
      t_desc_rd_err_resume = new(env);
      return t_desc_rd_err_resume;
    end
    if (name == "wr_lat_ahead_s2mm") begin
      t_wr_lat_ahead_s2mm = new(env);
      return t_wr_lat_ahead_s2mm;
    end
    return null;
  endfunction
endclass
