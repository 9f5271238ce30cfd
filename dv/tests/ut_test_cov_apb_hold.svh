// cov_apb_hold: APB accesses that start while the register crossing sees the core in reset
// (the integration page, resets: such an access waits up to 8 pclk cycles for the core to
// leave reset and is then carried; otherwise it completes with PSLVERR = 1 and PRDATA = 0,
// PREADY high at the latest in the tenth pclk cycle of its access phase). With rst_n held
// low (presetn high) for long: a read of ID and a write of BATCH must each complete with
// PSLVERR and PRDATA 0 within 10 pclk cycles of their access phase. Then a read of ID
// whose access phase starts with rst_n released in the same cycle must be carried: ID and
// no PSLVERR, also within the bound of the hold (8 cycles) and the crossing's relink.
// After the core reset the registers are set up again and one transfer completes.
class ut_test_cov_apb_hold extends ut_test_base;
  localparam int MAX_FAIL_PCLK = 10;  // access phase cycles of a failed access
  localparam int MAX_CARRY_PCLK = 40;  // the bench's bound for a carried one (relink)

  function new(ut_env env);
    super.new(env, "cov_apb_hold");
    watchdog_cycles = 100000;
  endfunction

  // One access; n = the access phase cycle in which PREADY is high (cycle 1 is the one that
  // starts with PENABLE), from the values the clocking block samples before each edge.
  // release_core: rst_n rises just after the start of the access phase.
  local task timed(input bit wr, input logic [15:0] addr, input logic [31:0] wdata,
                   input bit release_core, output logic [31:0] rdata, output bit slverr,
                   output bit ok, output int n);
    n = 0;
    fork
      env.apb.access(wr, addr, wdata, 4'hF, rdata, slverr, ok);
      begin
        @(posedge env.apb_vif.penable);
        if (release_core) begin
          #300ps;  // between two core edges
          env.sys.rst_n = 1'b1;
        end
        forever begin
          @(env.apb_vif.mst_cb);
          n++;
          if (env.apb_vif.mst_cb.pready === 1'b1) break;
        end
      end
    join
  endtask

  local function void check_failed(string what, logic [31:0] rdata, bit slverr, bit ok, int n);
    ut_dv_report::info($sformatf(
                       "%s: %s: PREADY in access cycle %0d, PSLVERR %0d, PRDATA 0x%08h",
                       name,
                       what,
                       n,
                       slverr,
                       rdata
                       ));
    void'(ut_dv_report::check(
        ok && slverr && rdata == 32'h0 && n <= MAX_FAIL_PCLK,
        $sformatf(
            "%s: %s in core reset: PSLVERR %0d PRDATA 0x%08h, access cycle %0d (ok %0d), limit %0d",
            name,
            what,
            slverr,
            rdata,
            n,
            ok,
            MAX_FAIL_PCLK)
    ));
  endfunction

  virtual task body();
    logic [31:0] rdata;
    bit          slverr;
    bit          ok;
    int          n;
    open_chan(0, 4);
    // the core held in reset; the crossing has seen it
    env.sys.rst_n = 1'b0;
    env.flush_all();
    ut_drain_flags::clear_all();
    env.mem_sb.flush();
    env.wait_cycles(200);
    timed(1'b0, REG_ID, 32'h0, 1'b0, rdata, slverr, ok, n);
    check_failed("read of ID", rdata, slverr, ok, n);
    timed(1'b1, REG_BATCH, 32'h0044_0003, 1'b0, rdata, slverr, ok, n);
    check_failed("write of BATCH", rdata, slverr, ok, n);
    env.wait_cycles(50);
    // rst_n released as the access phase starts: the held access is carried
    timed(1'b0, REG_ID, 32'h0, 1'b1, rdata, slverr, ok, n);
    ut_dv_report::info($sformatf(
                       "%s: ID at the release: PREADY in cycle %0d, PSLVERR %0d, PRDATA 0x%08h",
                       name,
                       n,
                       slverr,
                       rdata
                       ));
    void'(ut_dv_report::check(
        ok && !slverr && rdata == ID_VALUE && n <= MAX_CARRY_PCLK,
        $sformatf(
            "%s: read of ID at the release: PSLVERR %0d PRDATA 0x%08h, access cycle %0d",
            name,
            slverr,
            rdata,
            n)
    ));
    // the core's registers start over: set up again, one transfer
    repeat (8) @(env.sys.cb);
    foreach (env.model.ch[c]) env.sw.ring_restart(c);
    env.sw.init_global();
    open_chan(0, 4);
    post1(0, data_base(0) + 64'h10_0000 + 64'd3, 64'(2 * BURST_BYTES));
    env.sw.ring(0);
    finish_and_check(30000);
  endtask
endclass
