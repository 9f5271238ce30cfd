// ut_test_sel_rd: the tests of the read side: control, error, reset and performance cases;
// create() returns the test named by +UT_TEST, or null.
class ut_test_sel_rd;
  static function ut_test_base create(string name, ut_env env);
    ut_test_desc_interleave      t_desc_interleave;
    ut_test_drain_queued_ar      t_drain_queued_ar;
    ut_test_reset_apb_alone      t_reset_apb_alone;
    ut_test_reset_core_alone     t_reset_core_alone;
    ut_test_lat_class_lb         t_lat_class_lb;
    ut_test_halt_held_bytes      t_halt_held_bytes;
    ut_test_halt_drain           t_halt_drain;
    ut_test_early_codes          t_early_codes;
    ut_test_err_halt_codes       t_err_halt_codes;
    ut_test_ar_attrs             t_ar_attrs;
    ut_test_doorbell_no_work     t_doorbell_no_work;
    ut_test_burst_limits         t_burst_limits;
    ut_test_long_backpressure    t_long_backpressure;
    ut_test_perf_lat_sweep       t_perf_lat_sweep;
    ut_test_batch_cuts           t_batch_cuts;
    ut_test_qos_levels           t_qos_levels;
    ut_test_cpl_write_errors     t_cpl_write_errors;
    ut_test_desc_read_error_late t_desc_read_error_late;
    case (name)
      "desc_interleave": begin
        t_desc_interleave = new(env);
        return t_desc_interleave;
      end
      "drain_queued_ar": begin
        t_drain_queued_ar = new(env);
        return t_drain_queued_ar;
      end
      "reset_apb_alone": begin
        t_reset_apb_alone = new(env);
        return t_reset_apb_alone;
      end
      "reset_core_alone": begin
        t_reset_core_alone = new(env);
        return t_reset_core_alone;
      end
      "lat_class_lb": begin
        t_lat_class_lb = new(env);
        return t_lat_class_lb;
      end
      "halt_held_bytes": begin
        t_halt_held_bytes = new(env);
        return t_halt_held_bytes;
      end
      "halt_drain": begin
        t_halt_drain = new(env);
        return t_halt_drain;
      end
      "early_codes": begin
        t_early_codes = new(env);
        return t_early_codes;
      end
      "err_halt_codes": begin
        t_err_halt_codes = new(env);
        return t_err_halt_codes;
      end
      "ar_attrs": begin
        t_ar_attrs = new(env);
        return t_ar_attrs;
      end
      "doorbell_no_work": begin
        t_doorbell_no_work = new(env);
        return t_doorbell_no_work;
      end
      "burst_limits": begin
        t_burst_limits = new(env);
        return t_burst_limits;
      end
      "long_backpressure": begin
        t_long_backpressure = new(env);
        return t_long_backpressure;
      end
      "perf_lat_sweep": begin
        t_perf_lat_sweep = new(env);
        return t_perf_lat_sweep;
      end
      "cpl_write_errors": begin
        t_cpl_write_errors = new(env);
        return t_cpl_write_errors;
      end
      "desc_read_error_late": begin
        t_desc_read_error_late = new(env);
        return t_desc_read_error_late;
      end
      "batch_cuts": begin
        t_batch_cuts = new(env);
        return t_batch_cuts;
      end
      "qos_levels": begin
        t_qos_levels = new(env);
        return t_qos_levels;
      end
      default: return null;
    endcase
  endfunction
endclass
