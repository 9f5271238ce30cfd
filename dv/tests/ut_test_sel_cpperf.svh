// ut_test_sel_cpperf: the tests of copy performance, mixed three-direction traffic and the required cases with copy traffic;
// create() returns the test named by +UT_TEST, or null.
class ut_test_sel_cpperf;
  static function ut_test_base create(string name, ut_env env);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
