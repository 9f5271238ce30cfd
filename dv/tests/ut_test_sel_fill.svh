// ut_test_sel_fill: the tests of fill descriptors (OPCODE FILL);
// create() returns the test named by +UT_TEST, or null.
class ut_test_sel_fill;
  static function ut_test_base create(string name, ut_env env);
    ut_test_fill_model       t_fill_model;
    ut_test_fill_modes       t_fill_modes;
    ut_test_fill_random      t_fill_random;
    ut_test_fill_mixed       t_fill_mixed;
    ut_test_fill_drain       t_fill_drain;
    ut_test_fill_abort       t_fill_abort;
    ut_test_fill_halt        t_fill_halt;
    ut_test_fill_early_err   t_fill_early_err;
    ut_test_fill_wr_err      t_fill_wr_err;
    ut_test_perf_fill        t_perf_fill;
    ut_test_perf_fill_egress t_perf_fill_egress;
    case (name)
      "fill_model": begin
        t_fill_model = new(env);
        return t_fill_model;
      end
      "fill_modes": begin
        t_fill_modes = new(env);
        return t_fill_modes;
      end
      "fill_random": begin
        t_fill_random = new(env);
        return t_fill_random;
      end
      "fill_mixed": begin
        t_fill_mixed = new(env);
        return t_fill_mixed;
      end
      "fill_drain": begin
        t_fill_drain = new(env);
        return t_fill_drain;
      end
      "fill_abort": begin
        t_fill_abort = new(env);
        return t_fill_abort;
      end
      "fill_halt": begin
        t_fill_halt = new(env);
        return t_fill_halt;
      end
      "fill_early_err": begin
        t_fill_early_err = new(env);
        return t_fill_early_err;
      end
      "fill_wr_err": begin
        t_fill_wr_err = new(env);
        return t_fill_wr_err;
      end
      "perf_fill": begin
        t_perf_fill = new(env);
        return t_perf_fill;
      end
      "perf_fill_egress": begin
        t_perf_fill_egress = new(env);
        return t_perf_fill_egress;
      end
      default: return null;
    endcase
  endfunction
endclass
