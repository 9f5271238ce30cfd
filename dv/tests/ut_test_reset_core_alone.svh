// reset_core_alone: the core reset (rst_n) alone while an APB transfer waits for the core.
// Every channel moves traffic; the bench starts an APB access and pulls rst_n low (between
// two core edges, presetn stays high) in the setup phase of that access, before the core
// can have seen it. The access must complete with PSLVERR = 1 and PRDATA = 0 within
// MAX_PCLK cycles of pclk after the reset fell, while the core is still held in reset
// (the bound of the specification's resets section; 64 APB cycles, the bound of the
// bench's APB checker). Done for a read of ID and for a write of BATCH. A third access
// starts in its access phase and rst_n falls 0 to 30 ns later: it completes within the
// bound either normally (the core answered before its reset: ID and no PSLVERR) or with
// PSLVERR and PRDATA 0. After each release the next access works (ID), the core's
// registers read their reset values (BATCH), and new traffic on every channel completes.
class ut_test_reset_core_alone extends ut_test_base;
  localparam int MAX_PCLK = 64;
  localparam int HOLD_CORE = 400;  // core cycles rst_n stays low

  function new(ut_env env);
    super.new(env, "reset_core_alone");
    watchdog_cycles = 400000;
  endfunction

  local task traffic(ut_rng rng, int pkts);
    longint unsigned addrs[$];
    longint unsigned lens [$];
    int              n;
    for (int p = 0; p < pkts; p++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        n = int'(rng.range(1, 64'(PREFETCH)));
        addrs.delete();
        lens.delete();
        for (int i = 0; i < n; i++) begin
          addrs.push_back(rand_addr(rng, c));
          lens.push_back(rand_len(rng, 3));
        end
        post_chain(c, addrs, lens);
      end
    end
    for (int c = 0; c < NUM_CH; c++) env.sw.ring(c);
  endtask

  // rst_n falls now (between two core edges); the bench forgets what was in flight.
  local task core_reset_fall();
    env.sys.rst_n = 1'b0;
    env.flush_all();
    ut_drain_flags::clear_all();
    env.mem_sb.flush();
  endtask

  local task core_reset_release();
    env.flush_all();
    #1234ps;
    env.sys.rst_n = 1'b1;
    repeat (8) @(env.sys.cb);
    foreach (env.model.ch[c]) env.sw.ring_restart(c);
  endtask

  // One access with the core reset falling at a chosen point; returns what it gave.
  // when = 0: in the setup phase; when = 1: delay_ps after the access phase started.
  local task access_with_reset(input bit wr, input logic [15:0] addr, input logic [31:0] wdata,
                               input int when, input int delay_ps, output logic [31:0] rdata,
                               output bit slverr, output bit ok, output int pclk_cycles);
    bit counting;
    bit done;
    counting    = 1'b0;
    done        = 1'b0;
    pclk_cycles = 0;
    fork
      begin
        env.apb.access(wr, addr, wdata, 4'hF, rdata, slverr, ok);
        done = 1'b1;
      end
      begin
        if (when == 0) begin
          @(posedge env.apb_vif.psel);
        end else begin
          @(posedge env.apb_vif.penable);
          repeat (delay_ps) #1ps;
        end
        core_reset_fall();
        counting = 1'b1;
      end
      begin
        // APB cycles from the fall of rst_n to the edge that completes the access
        wait (counting);
        while (!done) begin
          @(posedge env.apb_vif.pclk);
          pclk_cycles++;
        end
      end
    join
  endtask

  local task check_access(string what, bit exp_normal_ok, logic [31:0] exp_data, logic [31:0] rdata,
                          bit slverr, bit ok, int pclk_cycles);
    bit good;
    ut_dv_report::info($sformatf(
                       "%s: %s: completed after %0d APB cycles, PSLVERR %0d, PRDATA 0x%08h",
                       name,
                       what,
                       pclk_cycles,
                       slverr,
                       rdata
                       ));
    void'(ut_dv_report::check(
        ok && pclk_cycles <= MAX_PCLK,
        $sformatf(
            "%s: %s: not complete within %0d APB cycles of the core reset (%0d, ok %0d)",
            name,
            what,
            MAX_PCLK,
            pclk_cycles,
            ok)
    ));
    good = slverr && rdata == 32'h0;
    if (exp_normal_ok) good = good || (!slverr && rdata == exp_data);
    void'(ut_dv_report::check(
        good,
        $sformatf(
            "%s: %s: PSLVERR %0d PRDATA 0x%08h, expected PSLVERR with PRDATA 0%s",
            name,
            what,
            slverr,
            rdata,
            exp_normal_ok ? " or a normal completion" : "")
    ));
  endtask

  virtual task body();
    ut_rng        rng;
    logic  [31:0] rdata;
    logic  [31:0] v;
    bit           slverr;
    bit           ok;
    int           n;
    rng = new(env.seed, 56);
    stress(rng, 70, 10, 24);
    for (int k = 0; k < 3; k++) begin
      for (int c = 0; c < NUM_CH; c++) open_chan(c, 4);
      env.sw.wr(REG_BATCH, 32'h0080_0001);
      traffic(rng, 3);
      env.wait_cycles(int'(rng.range(100, 800)));
      case (k)
        0: begin
          access_with_reset(1'b0, REG_ID, 32'h0, 0, 0, rdata, slverr, ok, n);
          check_access("read of ID, reset in its setup phase", 1'b0, 32'h0, rdata, slverr, ok, n);
        end
        1: begin
          access_with_reset(1'b1, REG_BATCH, 32'h0123_0004, 0, 0, rdata, slverr, ok, n);
          check_access("write of BATCH, reset in its setup phase", 1'b0, 32'h0, rdata, slverr, ok,
                       n);
        end
        default: begin
          access_with_reset(1'b0, REG_ID, 32'h0, 1, int'(rng.range(0, 30000)), rdata, slverr, ok,
                            n);
          check_access("read of ID, reset in its access phase", 1'b1, ID_VALUE, rdata, slverr, ok,
                       n);
        end
      endcase
      // the core is still in reset here (the bound is checked before the release)
      void'(ut_dv_report::check(
          env.sys.rst_n === 1'b0, $sformatf("%s: round %0d: the core left reset early", name, k)
      ));
      repeat (HOLD_CORE) @(env.sys.cb);
      core_reset_release();
      // the next access works; the core's registers are at their reset values
      env.sw.rd(REG_ID, v);
      void'(ut_dv_report::check(
          v == ID_VALUE, $sformatf("%s: round %0d: ID reads 0x%08h after the reset", name, k, v)
      ));
      expect_reg(REG_BATCH, 32'h0040_0001, $sformatf("round %0d: BATCH after the core reset", k));
      env.sw.init_global();
    end
    for (int c = 0; c < NUM_CH; c++) open_chan(c, 4);
    traffic(rng, 2);
    finish_and_check(300000);
  endtask
endclass
