// ut_test_sel_rv: the tests of the read-side review items; create() returns the test named by +UT_TEST, or
// null.
class ut_test_sel_rv;
  static function ut_test_base create(string name, ut_env env);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
