// ut_test_sel_cpperf: the tests of copy performance, mixed three-direction traffic and the
// required cases with copy traffic; create() returns the test named by +UT_TEST, or null.
class ut_test_sel_cpperf;
  static function ut_test_base create(string name, ut_env env);
    ut_test_perf_copy              t_perf_copy;
    ut_test_perf_copy_stall        t_perf_copy_stall;
    ut_test_perf_copy_egress       t_perf_copy_egress;
    ut_test_lat_class_both         t_lat_class_both;
    ut_test_mixed3_random          t_mixed3_random;
    ut_test_req_halt_gather_cp     t_req_halt_gather_cp;
    ut_test_req_drain_early_err_cp t_req_drain_early_err_cp;
    ut_test_req_rderr_halt_cp      t_req_rderr_halt_cp;
    ut_test_req_abort_lat_cp       t_req_abort_lat_cp;
    ut_test_req_sink_stall_cp      t_req_sink_stall_cp;
    ut_test_lbuf_lend_drains       t_lbuf_lend_drains;
    ut_test_lbuf_lend_switch       t_lbuf_lend_switch;
    case (name)
      "perf_copy": begin
        t_perf_copy = new(env);
        return t_perf_copy;
      end
      "perf_copy_stall": begin
        t_perf_copy_stall = new(env);
        return t_perf_copy_stall;
      end
      "perf_copy_egress": begin
        t_perf_copy_egress = new(env);
        return t_perf_copy_egress;
      end
      "lat_class_both": begin
        t_lat_class_both = new(env);
        return t_lat_class_both;
      end
      "mixed3_random": begin
        t_mixed3_random = new(env);
        return t_mixed3_random;
      end
      "req_halt_gather_cp": begin
        t_req_halt_gather_cp = new(env);
        return t_req_halt_gather_cp;
      end
      "req_drain_early_err_cp": begin
        t_req_drain_early_err_cp = new(env);
        return t_req_drain_early_err_cp;
      end
      "req_rderr_halt_cp": begin
        t_req_rderr_halt_cp = new(env);
        return t_req_rderr_halt_cp;
      end
      "req_abort_lat_cp": begin
        t_req_abort_lat_cp = new(env);
        return t_req_abort_lat_cp;
      end
      "req_sink_stall_cp": begin
        t_req_sink_stall_cp = new(env);
        return t_req_sink_stall_cp;
      end
      "lbuf_lend_drains": begin
        t_lbuf_lend_drains = new(env);
        return t_lbuf_lend_drains;
      end
      "lbuf_lend_switch": begin
        t_lbuf_lend_switch = new(env);
        return t_lbuf_lend_switch;
      end
      default: return null;
    endcase
  endfunction
endclass
