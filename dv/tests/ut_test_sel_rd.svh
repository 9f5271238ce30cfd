// ut_test_sel_rd: the tests of the read side: control, error, reset and performance cases;
// create() returns the test named by +UT_TEST, or null.
class ut_test_sel_rd;
  static function ut_test_base create(string name, ut_env env);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
