// ut_test_sel_wr: the tests of the write side (S2MM); create() returns the test named by
// +UT_TEST, or null.
class ut_test_sel_wr;
  static function ut_test_base create(string name, ut_env env);
    ut_test_selftest_s2mm      t_selftest_s2mm;
    ut_test_s2mm_aligned       t_s2mm_aligned;
    ut_test_s2mm_unaligned     t_s2mm_unaligned;
    ut_test_s2mm_4k            t_s2mm_4k;
    ut_test_s2mm_3d            t_s2mm_3d;
    ut_test_s2mm_keyhole       t_s2mm_keyhole;
    ut_test_s2mm_multi_desc    t_s2mm_multi_desc;
    ut_test_s2mm_short_pkt     t_s2mm_short_pkt;
    ut_test_s2mm_drop          t_s2mm_drop;
    ut_test_s2mm_tdest_range   t_s2mm_tdest_range;
    ut_test_s2mm_no_desc_stall t_s2mm_no_desc_stall;
    ut_test_s2mm_wbuf_full     t_s2mm_wbuf_full;
    ut_test_s2mm_berr          t_s2mm_berr;
    ut_test_s2mm_early_err     t_s2mm_early_err;
    ut_test_s2mm_keep          t_s2mm_keep;
    ut_test_s2mm_halt          t_s2mm_halt;
    ut_test_s2mm_drain         t_s2mm_drain;
    ut_test_s2mm_abort         t_s2mm_abort;
    ut_test_s2mm_reset         t_s2mm_reset;
    ut_test_mixed_random       t_mixed_random;
    ut_test_perf_s2mm          t_perf_s2mm;
    ut_test_s2mm_qos           t_s2mm_qos;
    ut_test_s2mm_credit_zero   t_s2mm_credit_zero;
    case (name)
      "selftest_s2mm": begin
        t_selftest_s2mm = new(env);
        return t_selftest_s2mm;
      end
      "s2mm_aligned": begin
        t_s2mm_aligned = new(env);
        return t_s2mm_aligned;
      end
      "s2mm_unaligned": begin
        t_s2mm_unaligned = new(env);
        return t_s2mm_unaligned;
      end
      "s2mm_4k": begin
        t_s2mm_4k = new(env);
        return t_s2mm_4k;
      end
      "s2mm_3d": begin
        t_s2mm_3d = new(env);
        return t_s2mm_3d;
      end
      "s2mm_keyhole": begin
        t_s2mm_keyhole = new(env);
        return t_s2mm_keyhole;
      end
      "s2mm_multi_desc": begin
        t_s2mm_multi_desc = new(env);
        return t_s2mm_multi_desc;
      end
      "s2mm_short_pkt": begin
        t_s2mm_short_pkt = new(env);
        return t_s2mm_short_pkt;
      end
      "s2mm_drop": begin
        t_s2mm_drop = new(env);
        return t_s2mm_drop;
      end
      "s2mm_tdest_range": begin
        t_s2mm_tdest_range = new(env);
        return t_s2mm_tdest_range;
      end
      "s2mm_no_desc_stall": begin
        t_s2mm_no_desc_stall = new(env);
        return t_s2mm_no_desc_stall;
      end
      "s2mm_wbuf_full": begin
        t_s2mm_wbuf_full = new(env);
        return t_s2mm_wbuf_full;
      end
      "s2mm_berr": begin
        t_s2mm_berr = new(env);
        return t_s2mm_berr;
      end
      "s2mm_early_err": begin
        t_s2mm_early_err = new(env);
        return t_s2mm_early_err;
      end
      "s2mm_keep": begin
        t_s2mm_keep = new(env);
        return t_s2mm_keep;
      end
      "s2mm_halt": begin
        t_s2mm_halt = new(env);
        return t_s2mm_halt;
      end
      "s2mm_drain": begin
        t_s2mm_drain = new(env);
        return t_s2mm_drain;
      end
      "s2mm_abort": begin
        t_s2mm_abort = new(env);
        return t_s2mm_abort;
      end
      "s2mm_reset": begin
        t_s2mm_reset = new(env);
        return t_s2mm_reset;
      end
      "mixed_random": begin
        t_mixed_random = new(env);
        return t_mixed_random;
      end
      "perf_s2mm": begin
        t_perf_s2mm = new(env);
        return t_perf_s2mm;
      end
      "s2mm_qos": begin
        t_s2mm_qos = new(env);
        return t_s2mm_qos;
      end
      "s2mm_credit_zero": begin
        t_s2mm_credit_zero = new(env);
        return t_s2mm_credit_zero;
      end
      default: return null;
    endcase
  endfunction
endclass
