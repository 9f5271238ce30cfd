// ut_test_sel_fix: the tests of the release fixes (stream close, fetch recovery, egress
// bank phases, checker antecedents); create() returns the test named by +UT_TEST, or null.
class ut_test_sel_fix;
  static function ut_test_base create(string name, ut_env env);
    if (name == "perf_egress_phases") begin
      ut_test_perf_egress_phases t;
      t = new(env);
      return t;
    end
    return null;
  endfunction
endclass
