// ut_test_sel: the list of tests; create() returns the test named by +UT_TEST, or null.
class ut_test_sel;
  static function ut_test_base create(string name, ut_env env);
    ut_test_selftest_apb        t_selftest_apb;
    ut_test_selftest_mem        t_selftest_mem;
    ut_test_selftest_stream     t_selftest_stream;
    ut_test_selftest_model      t_selftest_model;
    ut_test_selftest_sb         t_selftest_sb;
    ut_test_mm2s_smoke          t_mm2s_smoke;
    ut_test_mm2s_aligned        t_mm2s_aligned;
    ut_test_mm2s_unaligned      t_mm2s_unaligned;
    ut_test_mm2s_4k             t_mm2s_4k;
    ut_test_mm2s_gather         t_mm2s_gather;
    ut_test_mm2s_all_channels   t_mm2s_all_channels;
    ut_test_mm2s_backpressure   t_mm2s_backpressure;
    ut_test_mm2s_ring_wrap      t_mm2s_ring_wrap;
    ut_test_mm2s_early_errors   t_mm2s_early_errors;
    ut_test_mm2s_3d             t_mm2s_3d;
    ut_test_mm2s_keyhole        t_mm2s_keyhole;
    ut_test_mm2s_read_errors    t_mm2s_read_errors;
    ut_test_mm2s_doorbell_early t_mm2s_doorbell_early;
    ut_test_mm2s_drain          t_mm2s_drain;
    ut_test_mm2s_reset_traffic  t_mm2s_reset_traffic;
    ut_test_mm2s_random         t_mm2s_random;
    ut_test_mm2s_irq            t_mm2s_irq;
    ut_test_perf_egress         t_perf_egress;
    ut_test_perf_doorbell       t_perf_doorbell;
    ut_test_perf_fetch_to_data  t_perf_fetch_to_data;
    ut_test_perf_cpl            t_perf_cpl;
    ut_test_req_halt_gather     t_req_halt_gather;
    ut_test_req_drain_early_err t_req_drain_early_err;
    ut_test_req_rderr_halt      t_req_rderr_halt;
    ut_test_req_abort_lat       t_req_abort_lat;
    ut_test_req_sink_stall      t_req_sink_stall;
    ut_test_mm2s_drain_open     t_mm2s_drain_open;
    ut_test_mm2s_drain_offered  t_mm2s_drain_offered;
    ut_test_cov_rows            t_cov_rows;
    ut_test_cov_keyhole         t_cov_keyhole;
    ut_test_cov_resp_pos        t_cov_resp_pos;
    ut_test_cov_inflight        t_cov_inflight;
    ut_test_cov_sink_modes      t_cov_sink_modes;
    ut_test_error_resume        t_error_resume;
    ut_test_desc_read_error     t_desc_read_error;
    ut_test_cpl_batching        t_cpl_batching;
    ut_test_irq_coalesce        t_irq_coalesce;
    ut_test_regs_access         t_regs_access;
    ut_test_regs_strobe         t_regs_strobe;
    ut_test_grp_smoke           t_grp_smoke;
    ut_test_stop_cpl_writes     t_stop_cpl_writes;
    ut_test_chain_timeout       t_chain_timeout;
    ut_test_chain_length        t_chain_length;
    ut_test_qos_share           t_qos_share;
    ut_test_perf_lat_class      t_perf_lat_class;
    case (name)
      "selftest_apb": begin
        t_selftest_apb = new(env);
        return t_selftest_apb;
      end
      "selftest_mem": begin
        t_selftest_mem = new(env);
        return t_selftest_mem;
      end
      "selftest_stream": begin
        t_selftest_stream = new(env);
        return t_selftest_stream;
      end
      "selftest_model": begin
        t_selftest_model = new(env);
        return t_selftest_model;
      end
      "selftest_sb": begin
        t_selftest_sb = new(env);
        return t_selftest_sb;
      end
      "mm2s_smoke": begin
        t_mm2s_smoke = new(env);
        return t_mm2s_smoke;
      end
      "mm2s_aligned": begin
        t_mm2s_aligned = new(env);
        return t_mm2s_aligned;
      end
      "mm2s_unaligned": begin
        t_mm2s_unaligned = new(env);
        return t_mm2s_unaligned;
      end
      "mm2s_4k": begin
        t_mm2s_4k = new(env);
        return t_mm2s_4k;
      end
      "mm2s_gather": begin
        t_mm2s_gather = new(env);
        return t_mm2s_gather;
      end
      "mm2s_all_channels": begin
        t_mm2s_all_channels = new(env);
        return t_mm2s_all_channels;
      end
      "mm2s_backpressure": begin
        t_mm2s_backpressure = new(env);
        return t_mm2s_backpressure;
      end
      "mm2s_ring_wrap": begin
        t_mm2s_ring_wrap = new(env);
        return t_mm2s_ring_wrap;
      end
      "mm2s_early_errors": begin
        t_mm2s_early_errors = new(env);
        return t_mm2s_early_errors;
      end
      "mm2s_3d": begin
        t_mm2s_3d = new(env);
        return t_mm2s_3d;
      end
      "mm2s_keyhole": begin
        t_mm2s_keyhole = new(env);
        return t_mm2s_keyhole;
      end
      "mm2s_read_errors": begin
        t_mm2s_read_errors = new(env);
        return t_mm2s_read_errors;
      end
      "mm2s_doorbell_early": begin
        t_mm2s_doorbell_early = new(env);
        return t_mm2s_doorbell_early;
      end
      "mm2s_drain": begin
        t_mm2s_drain = new(env);
        return t_mm2s_drain;
      end
      "mm2s_reset_traffic": begin
        t_mm2s_reset_traffic = new(env);
        return t_mm2s_reset_traffic;
      end
      "mm2s_random": begin
        t_mm2s_random = new(env);
        return t_mm2s_random;
      end
      "mm2s_irq": begin
        t_mm2s_irq = new(env);
        return t_mm2s_irq;
      end
      "perf_egress": begin
        t_perf_egress = new(env);
        return t_perf_egress;
      end
      "perf_doorbell": begin
        t_perf_doorbell = new(env);
        return t_perf_doorbell;
      end
      "perf_fetch_to_data": begin
        t_perf_fetch_to_data = new(env);
        return t_perf_fetch_to_data;
      end
      "perf_cpl": begin
        t_perf_cpl = new(env);
        return t_perf_cpl;
      end
      "req_halt_gather": begin
        t_req_halt_gather = new(env);
        return t_req_halt_gather;
      end
      "req_drain_early_err": begin
        t_req_drain_early_err = new(env);
        return t_req_drain_early_err;
      end
      "req_rderr_halt": begin
        t_req_rderr_halt = new(env);
        return t_req_rderr_halt;
      end
      "req_abort_lat": begin
        t_req_abort_lat = new(env);
        return t_req_abort_lat;
      end
      "req_sink_stall": begin
        t_req_sink_stall = new(env);
        return t_req_sink_stall;
      end
      "mm2s_drain_open": begin
        t_mm2s_drain_open = new(env);
        return t_mm2s_drain_open;
      end
      "mm2s_drain_offered": begin
        t_mm2s_drain_offered = new(env);
        return t_mm2s_drain_offered;
      end
      "error_resume": begin
        t_error_resume = new(env);
        return t_error_resume;
      end
      "desc_read_error": begin
        t_desc_read_error = new(env);
        return t_desc_read_error;
      end
      "cpl_batching": begin
        t_cpl_batching = new(env);
        return t_cpl_batching;
      end
      "irq_coalesce": begin
        t_irq_coalesce = new(env);
        return t_irq_coalesce;
      end
      "regs_strobe": begin
        t_regs_strobe = new(env);
        return t_regs_strobe;
      end
      "stop_cpl_writes": begin
        t_stop_cpl_writes = new(env);
        return t_stop_cpl_writes;
      end
      "regs_access": begin
        t_regs_access = new(env);
        return t_regs_access;
      end
      "grp_smoke": begin
        t_grp_smoke = new(env);
        return t_grp_smoke;
      end
      "chain_length": begin
        t_chain_length = new(env);
        return t_chain_length;
      end
      "chain_timeout": begin
        t_chain_timeout = new(env);
        return t_chain_timeout;
      end
      "qos_share": begin
        t_qos_share = new(env);
        return t_qos_share;
      end
      "perf_lat_class": begin
        t_perf_lat_class = new(env);
        return t_perf_lat_class;
      end
      "cov_rows": begin
        t_cov_rows = new(env);
        return t_cov_rows;
      end
      "cov_keyhole": begin
        t_cov_keyhole = new(env);
        return t_cov_keyhole;
      end
      "cov_resp_pos": begin
        t_cov_resp_pos = new(env);
        return t_cov_resp_pos;
      end
      "cov_inflight": begin
        t_cov_inflight = new(env);
        return t_cov_inflight;
      end
      "cov_sink_modes": begin
        t_cov_sink_modes = new(env);
        return t_cov_sink_modes;
      end
      default: begin
        // Tests of the write side and of the read side's control, error and reset cases
        // have their own lists.
        ut_test_base       t;
        ut_test_fill_smoke t_fill;
        ut_test_crc_smoke  t_crc;
        if (name == "crc_smoke") begin
          t_crc = new(env);
          return t_crc;
        end
        if (name == "fill_smoke" || name == "fill_perf_smoke" || name == "fill_drain_smoke"
            || name == "fill_egress_smoke" || name == "fill_mix_smoke"
            || name == "fill_halt_smoke") begin
          t_fill = new(env, name);
          return t_fill;
        end
        t = ut_test_sel_wr::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_cp::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_cpperf::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_cov::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_rate::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_signoff::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_fill::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_ecc_wr::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_featdv::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_latcp::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_ecc_regs::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_ecc_rd::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_crcdv::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_eccdv::create(name, env);
        if (t != null) return t;
        t = ut_test_sel_fix::create(name, env);
        if (t != null) return t;
        return ut_test_sel_rd::create(name, env);
      end
    endcase
  endfunction
endclass
