// ut_test_sel_cp: the tests of memory-to-memory copy (MM2MM), directed;
// create() returns the test named by +UT_TEST, or null.
class ut_test_sel_cp;
  static function ut_test_base create(string name, ut_env env);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
