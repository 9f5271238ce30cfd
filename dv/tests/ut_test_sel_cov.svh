// ut_test_sel_cov: the tests written for coverage holes (write side, copy path, the
// register crossing and interrupt coalescing); create() returns the test named by +UT_TEST,
// or null.
class ut_test_sel_cov;
  static function ut_test_base create(string name, ut_env env);
    ut_test_cov_wr_limits t_cov_wr_limits;
    ut_test_cov_pool_lend t_cov_pool_lend;
    ut_test_cov_wr_err    t_cov_wr_err;
    ut_test_cov_s2mm_ends t_cov_s2mm_ends;
    ut_test_cov_btrack    t_cov_btrack;
    ut_test_cov_apb_hold  t_cov_apb_hold;
    ut_test_cov_coal_hold t_cov_coal_hold;
    ut_test_cov_msi_turn  t_cov_msi_turn;
    ut_test_cov_lat_wr    t_cov_lat_wr;
    case (name)
      "cov_wr_limits": begin
        t_cov_wr_limits = new(env);
        return t_cov_wr_limits;
      end
      "cov_pool_lend": begin
        t_cov_pool_lend = new(env);
        return t_cov_pool_lend;
      end
      "cov_wr_err": begin
        t_cov_wr_err = new(env);
        return t_cov_wr_err;
      end
      "cov_s2mm_ends": begin
        t_cov_s2mm_ends = new(env);
        return t_cov_s2mm_ends;
      end
      "cov_btrack": begin
        t_cov_btrack = new(env);
        return t_cov_btrack;
      end
      "cov_apb_hold": begin
        t_cov_apb_hold = new(env);
        return t_cov_apb_hold;
      end
      "cov_coal_hold": begin
        t_cov_coal_hold = new(env);
        return t_cov_coal_hold;
      end
      "cov_msi_turn": begin
        t_cov_msi_turn = new(env);
        return t_cov_msi_turn;
      end
      "cov_lat_wr": begin
        t_cov_lat_wr = new(env);
        return t_cov_lat_wr;
      end
      default: return null;
    endcase
  endfunction
endclass
