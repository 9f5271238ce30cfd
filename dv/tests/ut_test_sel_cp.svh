// ut_test_sel_cp: the tests of memory-to-memory copy (MM2MM), directed;
// create() returns the test named by +UT_TEST, or null.
class ut_test_sel_cp;
  static function ut_test_base create(string name, ut_env env);
    ut_test_mm2mm_model            t_mm2mm_model;
    ut_test_mm2mm_aligned          t_mm2mm_aligned;
    ut_test_mm2mm_offsets          t_mm2mm_offsets;
    ut_test_mm2mm_unaligned        t_mm2mm_unaligned;
    ut_test_mm2mm_4k               t_mm2mm_4k;
    ut_test_mm2mm_3d               t_mm2mm_3d;
    ut_test_mm2mm_keyhole          t_mm2mm_keyhole_src;
    ut_test_mm2mm_keyhole          t_mm2mm_keyhole_dst;
    ut_test_mm2mm_keyhole          t_mm2mm_keyhole_both;
    ut_test_mm2mm_rd_err           t_mm2mm_rd_err;
    ut_test_mm2mm_wr_err           t_mm2mm_wr_err;
    ut_test_mm2mm_err_order        t_mm2mm_err_order;
    ut_test_mm2mm_err_order        t_mm2mm_err_order_tight;
    ut_test_mm2mm_err_order_random t_mm2mm_err_order_random;
    ut_test_mm2mm_early_err        t_mm2mm_early_err;
    ut_test_mm2mm_halt             t_mm2mm_halt;
    ut_test_mm2mm_drain            t_mm2mm_drain;
    ut_test_mm2mm_abort            t_mm2mm_abort;
    ut_test_mm2mm_lat_class        t_mm2mm_lat_class;
    case (name)
      "mm2mm_model": begin
        t_mm2mm_model = new(env);
        return t_mm2mm_model;
      end
      "mm2mm_aligned": begin
        t_mm2mm_aligned = new(env);
        return t_mm2mm_aligned;
      end
      "mm2mm_offsets": begin
        t_mm2mm_offsets = new(env);
        return t_mm2mm_offsets;
      end
      "mm2mm_unaligned": begin
        t_mm2mm_unaligned = new(env);
        return t_mm2mm_unaligned;
      end
      "mm2mm_4k": begin
        t_mm2mm_4k = new(env);
        return t_mm2mm_4k;
      end
      "mm2mm_3d": begin
        t_mm2mm_3d = new(env);
        return t_mm2mm_3d;
      end
      "mm2mm_keyhole_src": begin
        t_mm2mm_keyhole_src = new(env, 0);
        return t_mm2mm_keyhole_src;
      end
      "mm2mm_keyhole_dst": begin
        t_mm2mm_keyhole_dst = new(env, 1);
        return t_mm2mm_keyhole_dst;
      end
      "mm2mm_keyhole_both": begin
        t_mm2mm_keyhole_both = new(env, 2);
        return t_mm2mm_keyhole_both;
      end
      "mm2mm_rd_err": begin
        t_mm2mm_rd_err = new(env);
        return t_mm2mm_rd_err;
      end
      "mm2mm_wr_err": begin
        t_mm2mm_wr_err = new(env);
        return t_mm2mm_wr_err;
      end
      "mm2mm_err_order": begin
        t_mm2mm_err_order = new(env, 1'b0);
        return t_mm2mm_err_order;
      end
      "mm2mm_err_order_tight": begin
        t_mm2mm_err_order_tight = new(env, 1'b1);
        return t_mm2mm_err_order_tight;
      end
      "mm2mm_err_order_random": begin
        t_mm2mm_err_order_random = new(env);
        return t_mm2mm_err_order_random;
      end
      "mm2mm_early_err": begin
        t_mm2mm_early_err = new(env);
        return t_mm2mm_early_err;
      end
      "mm2mm_halt": begin
        t_mm2mm_halt = new(env);
        return t_mm2mm_halt;
      end
      "mm2mm_drain": begin
        t_mm2mm_drain = new(env);
        return t_mm2mm_drain;
      end
      "mm2mm_abort": begin
        t_mm2mm_abort = new(env);
        return t_mm2mm_abort;
      end
      "mm2mm_lat_class": begin
        t_mm2mm_lat_class = new(env);
        return t_mm2mm_lat_class;
      end
      default: return null;
    endcase
  endfunction
endclass
