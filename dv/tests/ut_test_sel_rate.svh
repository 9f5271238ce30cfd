// ut_test_sel_rate: the rate regulators' smoke check; create() returns the test named by
// +UT_TEST, or null.
class ut_test_sel_rate;
  static function ut_test_base create(string name, ut_env env);
    ut_test_rate_smoke    t_rate_smoke;
    ut_test_rate_smoke_wr t_rate_smoke_wr;
    case (name)
      "rate_smoke": begin
        t_rate_smoke = new(env);
        return t_rate_smoke;
      end
      "rate_smoke_wr": begin
        t_rate_smoke_wr = new(env);
        return t_rate_smoke_wr;
      end
      default: return null;
    endcase
  endfunction
endclass
