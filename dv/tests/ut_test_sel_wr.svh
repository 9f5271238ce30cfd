// ut_test_sel_wr: the tests of the write side (S2MM); create() returns the test named by
// +UT_TEST, or null.
class ut_test_sel_wr;
  static function ut_test_base create(string name, ut_env env);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
