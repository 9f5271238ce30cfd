// ut_test_sel_signoff: the tests written for the mutants that survived the suite; create()
// returns the test named by +UT_TEST, or null.
class ut_test_sel_signoff;
  static function ut_test_base create(string name, ut_env env);
    ut_test_regs_page_alias     t_regs_page_alias;
    ut_test_regs_counters_apart t_regs_counters_apart;
    ut_test_drain_fetch_race    t_drain_fetch_race;
    case (name)
      "regs_page_alias": begin
        t_regs_page_alias = new(env);
        return t_regs_page_alias;
      end
      "regs_counters_apart": begin
        t_regs_counters_apart = new(env);
        return t_regs_counters_apart;
      end
      "drain_fetch_race": begin
        t_drain_fetch_race = new(env);
        return t_drain_fetch_race;
      end
      default: return null;
    endcase
  endfunction
endclass
