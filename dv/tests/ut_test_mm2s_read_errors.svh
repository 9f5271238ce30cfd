// mm2s_read_errors: every read response type and which beat fails first: SLVERR on a
// middle beat, DECERR on the last beat, EXOKAY only, SLVERR before DECERR and DECERR before
// SLVERR within one transfer, an error on the first beat of a multi-burst transfer; the
// transfer is sent completely with TLAST (data delivered as read), its record carries
// RD_SLAVE or RD_DECODE as the first failing beat says, the transfers after it are clean.
// CONT_ON_ERR is set; the error log keeps the first failing descriptor.
class ut_test_mm2s_read_errors extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_read_errors");
    watchdog_cycles = 150000;
  endfunction

  virtual task body();
    longint unsigned        a;
    longint unsigned        wb;
    logic            [31:0] v;
    wb = 64'(DATA_BYTES);
    a  = data_base(0) + 64'h10_0000;
    // error words, one range per case (4 KB apart)
    env.mcfg.add_range(a + 64'h0000 + 2 * wb, a + 64'h0000 + 3 * wb - 1, AXI_RESP_SLVERR);
    env.mcfg.add_range(a + 64'h1000 + 5 * wb, a + 64'h1000 + 6 * wb - 1, AXI_RESP_DECERR);
    env.mcfg.add_range(a + 64'h2000, a + 64'h2FFF, AXI_RESP_EXOKAY);
    env.mcfg.add_range(a + 64'h3000 + 1 * wb, a + 64'h3000 + 2 * wb - 1, AXI_RESP_SLVERR);
    env.mcfg.add_range(a + 64'h3000 + 3 * wb, a + 64'h3000 + 4 * wb - 1, AXI_RESP_DECERR);
    env.mcfg.add_range(a + 64'h4000 + 1 * wb, a + 64'h4000 + 2 * wb - 1, AXI_RESP_DECERR);
    env.mcfg.add_range(a + 64'h4000 + 3 * wb, a + 64'h4000 + 4 * wb - 1, AXI_RESP_SLVERR);
    env.mcfg.add_range(a + 64'h5000, a + 64'h5000 + wb - 1, AXI_RESP_SLVERR);
    open_chan(0, 5, 1'b1);
    post1(0, a + 64'h0000 + 64'd7, 4 * wb);  // SLVERR on a middle beat
    post1(0, a + 64'h8000, 3 * wb);  // clean
    post1(0, a + 64'h1000 + 64'd1, 6 * wb - 1);  // DECERR on the last beat
    post1(0, a + 64'h2000 + 64'd5, 2 * wb);  // EXOKAY only
    post1(0, a + 64'h3000, 6 * wb);  // SLVERR before DECERR
    post1(0, a + 64'h4000, 6 * wb);  // DECERR before SLVERR
    post1(0, a + 64'h5000 + 64'd2, 64'(3 * BURST_BYTES));  // first beat of several bursts
    post1(0, a + 64'h9000, 5);  // clean
    env.sw.ring(0);
    finish_and_check(120000);
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[ERR_LOG_VALID] && v[3:0] == 4'(ERR_RD_SLAVE) && v[31:16] == 0,
        $sformatf(
            "mm2s_read_errors: ERR_LOG 0x%08h, expected %s", v, "RD_SLAVE at index 0")
    ));
    void'(ut_dv_report::check(
        env.mon.resp_count[AXI_RESP_SLVERR] > 0 &&
                              env.mon.resp_count[AXI_RESP_DECERR] > 0 &&
                              env.mon.resp_count[AXI_RESP_EXOKAY] > 0,
        "mm2s_read_errors: not every response type was returned"
    ));
  endtask
endclass
