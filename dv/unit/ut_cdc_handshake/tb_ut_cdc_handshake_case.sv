// tb_ut_cdc_handshake_case: one parameter set of the ut_cdc_handshake unit test.
// Two unrelated clocks (periods and phase offset chosen so that no edge of one meets an
// edge of the other). The source starts transfers with random request data whenever it is
// not busy (back to back, or after random idle cycles) and changes src_req_data in every
// other cycle; the destination acknowledges each request after 0 to 4 cycles with random
// response data and shows random data on dst_rsp_data otherwise. Checks: exactly one
// dst_req per start, with the start's data, held until the acknowledge; dst_req high after
// the second dst_clk edge following the start edge; exactly one src_done per acknowledge,
// with its data, after the second src_clk edge following the acknowledge edge; src_busy
// high from the cycle after the start to src_done and low again within RTZ_MAX source
// cycles (return to zero); no src_fail without a reset; src_rsp_data stable until the next
// acknowledge. Resets in the middle of traffic: both domains together; the source alone
// (the request in flight is delivered at most once, with its data, its acknowledge gives
// no src_done, nothing else reaches the destination); the destination alone, short or
// long (the open transfer ends with src_fail within FAIL_MAX source edges of the reset,
// or src_done if its acknowledge had been given; a failed request never reaches the
// destination; starts while the destination is down fail within FAIL_MAX source edges).
// After each reset the following transfers must complete normally.
module tb_ut_cdc_handshake_case #(
    parameter int REQ_W     = 32,
    parameter int RSP_W     = 32,
    parameter int SRC_HALF  = 5000,  // source half period, ps
    parameter int DST_HALF  = 1000,  // destination half period, ps
    parameter int DST_PHASE = 300,   // destination clock start offset, ps
    parameter int CASE_ID   = 0
) (
    output logic        done,   // the case has run to its end
    output int unsigned errors  // number of mismatches seen
);

  localparam int MAX_PRINT = 8;
  localparam int REQ_RW = ((REQ_W + 31) / 32) * 32;
  localparam int RSP_RW = ((RSP_W + 31) / 32) * 32;
  localparam int EDGES = 3;  // edge, counted from the sending edge, that samples the pulse
  localparam int MAX_ACK = 4;  // most destination cycles before an acknowledge
  // Source edges from a destination reset to src_fail of an open transfer, while the
  // reset lasts: two synchronizer edges, one late resolution, one edge, and for a start
  // held while the destination is seen down its 8 hold cycles (HOLD_CYC of the cell).
  localparam int FAIL_MAX = 4 + 8;
  // Source cycles from src_done until src_busy falls: the destination sees the request
  // low (three of its edges) and shows ready (one more), the source sees both levels
  // (three of its edges), plus one cycle of phase.
  localparam int RTZ_MAX = 4 + (4 * DST_HALF + SRC_HALF - 1) / SRC_HALF;

  // ---------------------------------------------------------------- clocks and DUT
  logic             src_clk = 1'b0;
  logic             dst_clk = 1'b0;
  logic             src_rst_n;
  logic             dst_rst_n;
  logic             src_start;
  logic [REQ_W-1:0] src_req_data;
  logic             src_busy;
  logic             src_done;
  logic             src_fail;
  logic [RSP_W-1:0] src_rsp_data;
  logic             dst_req;
  logic [REQ_W-1:0] dst_req_data;
  logic             dst_ack;
  logic [RSP_W-1:0] dst_rsp_data;

  always #(SRC_HALF * 1ps) src_clk = ~src_clk;

  initial begin
    #(DST_PHASE * 1ps);
    forever #(DST_HALF * 1ps) dst_clk = ~dst_clk;
  end

  ut_cdc_handshake #(
      .REQ_W(REQ_W),
      .RSP_W(RSP_W)
  ) u_dut (
      .src_clk     (src_clk),
      .src_rst_n   (src_rst_n),
      .src_start   (src_start),
      .src_req_data(src_req_data),
      .src_busy    (src_busy),
      .src_done    (src_done),
      .src_fail    (src_fail),
      .src_rsp_data(src_rsp_data),
      .dst_clk     (dst_clk),
      .dst_rst_n   (dst_rst_n),
      .dst_req     (dst_req),
      .dst_req_data(dst_req_data),
      .dst_ack     (dst_ack),
      .dst_rsp_data(dst_rsp_data)
  );

  // ---------------------------------------------------------------- reporting
  string name;
  string first_err;

  initial begin
    name   = $sformatf("REQ%0d_RSP%0d_src%0dps_dst%0dps", REQ_W, RSP_W, 2 * SRC_HALF, 2 * DST_HALF);
    errors = 0;
    done   = 1'b0;
  end

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_err = $sformatf("%s at %0t: %s", name, $time, msg);
    if (errors <= MAX_PRINT) begin
      $display("ERROR ut_cdc_handshake %s at %0t: %s", name, $time, msg);
    end
  endtask

  // ---------------------------------------------------------------- random numbers
  int unsigned rng_q;

  function automatic int unsigned rnd();
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    return rng_q;
  endfunction

  function automatic logic chance(input int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic logic [REQ_W-1:0] rnd_req();
    logic [REQ_RW-1:0] v;
    for (int i = 0; i < REQ_RW / 32; i++) v[32*i+:32] = rnd();
    return v[REQ_W-1:0];
  endfunction

  function automatic logic [RSP_W-1:0] rnd_rsp();
    logic [RSP_RW-1:0] v;
    for (int i = 0; i < RSP_RW / 32; i++) v[32*i+:32] = rnd();
    return v[RSP_W-1:0];
  endfunction

  // ---------------------------------------------------------------- reference model
  // Source side state (written on src_clk edges)
  logic        [REQ_W-1:0] cur_req;  // data of the transfer in flight
  bit                      req_wait;  // started, dst_req not yet seen
  int                      dst_edges;  // dst_clk edges since the start edge
  bit                      req_late;
  // Destination side state (written on dst_clk edges)
  bit                      dst_pend;  // dst_req seen, not yet acknowledged
  bit                      ack_wait;  // acknowledged, src_done not yet seen
  logic        [RSP_W-1:0] ack_rsp;  // data of that acknowledge
  int                      src_edges;  // src_clk edges since the acknowledge edge
  bit                      done_late;
  logic        [RSP_W-1:0] last_rsp;  // response of the last src_done
  bit                      have_rsp;
  bit                      model_on;
  int unsigned             n_start;
  int unsigned             n_req;
  int unsigned             n_ack;
  int unsigned             n_done;
  int unsigned             n_ack0;  // acknowledges in the dst_req cycle
  int unsigned             n_reset_busy;  // resets with a transfer in flight
  bit                      open_t;  // a transfer is open (source side)
  int                      rtz_edges;  // source edges since src_done, busy still high
  int                      fail_edges;  // source edges open with the destination down
  bit                      glitch_ok;  // the source was reset with its request in flight
  bit                      orphan;  // the request being served belongs to a reset source
  bit                      relax;  // a one-sided reset happened: no exact request timing
  bit                      released;  // that reset has ended
  bit                      t_after_rel;  // the open transfer started after it ended
  bit                      dst_down;  // the destination is or was reset, no transfer since
  int unsigned             n_fail;
  int unsigned             n_glitch;  // requests delivered after their source was reset
  int unsigned             n_fail_wait;  // failed transfers that had raised a request

  task automatic model_clear();
    req_wait   = 1'b0;
    req_late   = 1'b0;
    dst_pend   = 1'b0;
    ack_wait   = 1'b0;
    done_late  = 1'b0;
    have_rsp   = 1'b0;
    dst_edges  = 0;
    src_edges  = 0;
    open_t     = 1'b0;
    rtz_edges  = 0;
    fail_edges = 0;
    glitch_ok  = 1'b0;
    orphan     = 1'b0;
    dst_down   = 1'b0;
  endtask

  always @(posedge src_clk) begin
    if (model_on && src_rst_n) begin
      if (open_t && src_busy !== 1'b1) fail("src_busy low while a transfer is open");
      if (!open_t && src_busy === 1'b1 && !relax) begin
        rtz_edges++;
        if (rtz_edges == RTZ_MAX + 1) begin
          fail($sformatf("src_busy still high %0d src_clk cycles after src_done", RTZ_MAX));
        end
      end else begin
        rtz_edges = 0;
      end
      if (open_t && !dst_rst_n) fail_edges++;
      else fail_edges = 0;
      if (fail_edges == FAIL_MAX + 1) begin
        fail($sformatf("no src_fail %0d src_clk edges with the destination down", FAIL_MAX));
      end
      if (ack_wait) src_edges++;
      if (src_done === 1'b1 && src_fail === 1'b1) fail("src_done and src_fail together");
      if (src_fail === 1'b1) begin
        if (!open_t) fail("src_fail without an open transfer");
        if (!relax) fail("src_fail without a reset");
        if (req_wait) n_fail_wait++;
        open_t   = 1'b0;
        req_wait = 1'b0;  // a failed request must never reach the destination
        ack_wait = 1'b0;
        have_rsp = 1'b0;  // an acknowledge may have been given and not returned
        n_fail++;
      end else if (src_done === 1'b1) begin
        if (!ack_wait || !open_t) fail("src_done without a dst_ack");
        else begin
          if (src_edges != EDGES && !relax) begin
            fail($sformatf(
                 "src_done sampled at the src_clk edge %0d after dst_ack, expected %0d",
                 src_edges,
                 EDGES
                 ));
          end
          if (src_rsp_data !== ack_rsp) begin
            fail($sformatf("src_rsp_data %h, acknowledged %h", src_rsp_data, ack_rsp));
          end
          ack_wait = 1'b0;
          last_rsp = ack_rsp;
          have_rsp = 1'b1;
          n_done++;
          if (t_after_rel) begin
            relax    = 1'b0;
            dst_down = 1'b0;
          end
        end
        open_t = 1'b0;
      end else if (ack_wait && src_edges >= EDGES && !done_late && dst_rst_n && !dst_down) begin
        fail($sformatf("no src_done %0d src_clk edges after dst_ack", src_edges));
        done_late = 1'b1;
      end
      if (!ack_wait && have_rsp && src_done !== 1'b1 && src_rsp_data !== last_rsp) begin
        fail($sformatf("src_rsp_data %h changed from %h without a dst_ack", src_rsp_data, last_rsp
             ));
      end
      if (src_start && !src_busy) begin
        cur_req     = src_req_data;
        req_wait    = 1'b1;
        req_late    = 1'b0;
        dst_edges   = 0;
        open_t      = 1'b1;
        glitch_ok   = 1'b0;
        t_after_rel = released;
        n_start++;
      end
    end
  end

  always @(posedge dst_clk) begin
    if (model_on && dst_rst_n) begin
      if (req_wait) dst_edges++;
      if (dst_req === 1'b1) begin
        if (dst_pend) fail("dst_req while a request is pending");
        if (glitch_ok) begin
          // the request of a source reset after raising it, delivered once
          glitch_ok = 1'b0;
          orphan    = 1'b1;
          dst_pend  = 1'b1;
          n_glitch++;
          n_req++;
        end else if (!req_wait) begin
          fail("dst_req without a src_start");
        end else begin
          if (dst_edges != EDGES && !relax) begin
            fail($sformatf(
                 "dst_req sampled at the dst_clk edge %0d after src_start, expected %0d",
                 dst_edges,
                 EDGES
                 ));
          end
          req_wait = 1'b0;
          dst_pend = 1'b1;
          n_req++;
        end
      end else if (req_wait && dst_edges >= EDGES && !req_late && !relax) begin
        fail($sformatf("no dst_req %0d dst_clk edges after src_start", dst_edges));
        req_late = 1'b1;
      end
      if (dst_pend && dst_req_data !== cur_req) begin
        fail($sformatf("dst_req_data %h, started with %h", dst_req_data, cur_req));
      end
      if (dst_ack === 1'b1 && dst_pend) begin
        if (dst_req === 1'b1) n_ack0++;
        dst_pend = 1'b0;
        if (orphan) begin
          orphan = 1'b0;  // its source was reset: no src_done
        end else begin
          ack_wait  = 1'b1;
          ack_rsp   = dst_rsp_data;
          src_edges = 0;
          done_late = 1'b0;
        end
        n_ack++;
      end
    end
  end

  // ---------------------------------------------------------------- stimulus
  int unsigned p_start;  // percent of idle source cycles that start a transfer
  bit          src_on;  // the source may start transfers

  always @(negedge src_clk) begin
    if (src_on && src_rst_n && !src_busy && !src_start && chance(p_start)) begin
      src_start    <= 1'b1;
      src_req_data <= rnd_req();
    end else begin
      src_start    <= 1'b0;
      src_req_data <= rnd_req();
    end
  end

  bit dst_seen;  // a request is waiting for the acknowledge
  int ack_delay;

  always @(negedge dst_clk) begin
    dst_ack      <= 1'b0;
    dst_rsp_data <= rnd_rsp();
    if (dst_rst_n) begin
      if (dst_req === 1'b1 && !dst_seen) begin
        dst_seen  = 1'b1;
        ack_delay = int'(rnd() % (MAX_ACK + 1));
      end
      if (dst_seen) begin
        if (ack_delay == 0) begin
          dst_ack <= 1'b1;
          dst_seen = 1'b0;
        end else begin
          ack_delay--;
        end
      end
    end else begin
      dst_seen = 1'b0;
    end
  end

  // Both resets together, at a time that is on no clock edge (in the middle of traffic,
  // in a source cycle with a transfer in flight), then released each on a falling edge of
  // its own clock.
  task automatic reset_both(input int src_cycles, input bit at_once);
    int guard;
    if (!at_once) begin
      guard = 0;
      do begin
        @(negedge src_clk);
        guard++;
      end while (src_busy !== 1'b1 && guard < 20);
      #(37ps);
      if (src_busy) n_reset_busy++;
    end
    src_on    = 1'b0;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    model_clear();
    repeat (src_cycles) @(negedge src_clk);
    repeat (4) @(negedge dst_clk);
    fork
      begin
        @(negedge src_clk);
        src_rst_n = 1'b1;
      end
      begin
        @(negedge dst_clk);
        dst_rst_n = 1'b1;
      end
    join
    repeat (4) @(negedge src_clk);
    repeat (4) @(negedge dst_clk);
  endtask

  // Source reset alone at a time on no clock edge, with a transfer in flight.
  task automatic reset_src(input int src_cycles);
    int guard;
    guard = 0;
    do begin
      @(negedge src_clk);
      guard++;
    end while (!open_t && guard < 40);
    #(37ps);
    if (open_t) n_reset_busy++;
    src_on      = 1'b0;
    src_rst_n   = 1'b0;
    relax       = 1'b1;
    released    = 1'b0;
    t_after_rel = 1'b0;
    glitch_ok   = req_wait;  // a request not yet delivered may still be, once
    if (dst_pend) orphan = 1'b1;  // a request being served gives no src_done
    req_wait = 1'b0;
    ack_wait = 1'b0;
    open_t   = 1'b0;
    have_rsp = 1'b0;
    repeat (src_cycles) @(negedge src_clk);
    src_rst_n = 1'b1;
    released  = 1'b1;
    repeat (2) @(negedge src_clk);
  endtask

  // Destination reset alone, short or long, with a transfer waiting; the source keeps
  // starting transfers, which fail while the destination is down.
  task automatic reset_dst(input int dst_cycles);
    int guard;
    guard = 0;
    do begin
      @(negedge src_clk);
      guard++;
    end while (!open_t && guard < 40);
    #(53ps);
    if (open_t) n_reset_busy++;
    dst_rst_n   = 1'b0;
    relax       = 1'b1;
    released    = 1'b0;
    t_after_rel = 1'b0;
    dst_down    = 1'b1;
    dst_pend    = 1'b0;
    orphan      = 1'b0;
    glitch_ok   = 1'b0;
    have_rsp    = 1'b0;
    dst_seen    = 1'b0;  // the pending request is gone with the reset
    repeat (dst_cycles) @(negedge dst_clk);
    dst_rst_n = 1'b1;
    released  = 1'b1;
  endtask

  task automatic run(input int transfers, input int unsigned p);
    int unsigned target;
    int          guard;
    target  = n_done + transfers;
    p_start = p;
    src_on  = 1'b1;
    guard   = 0;
    while (n_done < target && guard < transfers * 400) begin
      @(negedge src_clk);
      guard++;
    end
    if (n_done < target) fail($sformatf("%0d transfers done of %0d", n_done, target));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("UT_SEED=%d", seed)) seed = 1;
    rng_q = (seed * 32'h9E37_79B9) ^ ((CASE_ID + 1) * 32'h85EB_CA6B);
    if (rng_q == 0) rng_q = 1;
    model_on     = 1'b0;
    src_on       = 1'b0;
    p_start      = 0;
    dst_seen     = 1'b0;
    ack_delay    = 0;
    src_start    = 1'b0;
    src_req_data = '0;
    dst_ack      = 1'b0;
    dst_rsp_data = '0;
    n_start      = 0;
    n_req        = 0;
    n_ack        = 0;
    n_done       = 0;
    n_ack0       = 0;
    n_reset_busy = 0;
    n_fail       = 0;
    n_glitch     = 0;
    n_fail_wait  = 0;
    relax        = 1'b0;
    released     = 1'b1;
    model_clear();
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    model_on  = 1'b1;
    #(1ps);
    reset_both(3, 1'b1);
    run(60, 100);
    run(60, 30);
    repeat (3) begin
      // reset while a transfer is in flight
      src_on  = 1'b1;
      p_start = 100;
      repeat (5 + int'(rnd() % 20)) @(negedge src_clk);
      reset_both(2 + int'(rnd() % 3), 1'b0);
      run(30, 60);
    end
    repeat (3) begin
      // source reset alone while a transfer is in flight
      src_on  = 1'b1;
      p_start = 100;
      repeat (5 + int'(rnd() % 20)) @(negedge src_clk);
      reset_src(1 + int'(rnd() % 3));
      run(30, 60);
    end
    repeat (2) begin
      // destination reset alone, a few destination cycles, with a transfer waiting
      src_on  = 1'b1;
      p_start = 100;
      repeat (5 + int'(rnd() % 20)) @(negedge src_clk);
      reset_dst(1 + int'(rnd() % 3));
      run(30, 60);
      // ... and long, while the source keeps starting transfers
      repeat (5 + int'(rnd() % 20)) @(negedge src_clk);
      fork
        reset_dst(40 + int'(rnd() % 40));
        begin
          p_start = 100;
          src_on  = 1'b1;
        end
      join
      run(30, 60);
    end
    run(60, 100);
    src_on = 1'b0;
    repeat (8) @(negedge src_clk);
    repeat (8) @(negedge dst_clk);
    if (src_busy !== 1'b0 || req_wait || dst_pend || ack_wait) begin
      fail("a transfer did not complete at the end");
    end
    if (n_ack0 == 0) fail("no acknowledge in the dst_req cycle");
    if (n_reset_busy < 10)
      fail($sformatf("%0d of 10 resets with a transfer in flight", n_reset_busy));
    if (n_fail == 0 || n_fail_wait == 0) begin
      fail($sformatf("%0d failed transfers, %0d of them with a request", n_fail, n_fail_wait));
    end
    $display("INFO ut_cdc_handshake %s: %0d starts, %0d dst_req, %0d dst_ack, %0d src_done", name,
             n_start, n_req, n_ack, n_done);
    $display("INFO ut_cdc_handshake %s: %0d acknowledges in the dst_req cycle", name, n_ack0);
    $display("INFO ut_cdc_handshake %s: %0d of 10 resets with a transfer in flight", name,
             n_reset_busy);
    $display("INFO ut_cdc_handshake %s: %0d src_fail (%0d with request), %0d of a reset source",
             name, n_fail, n_fail_wait, n_glitch);
    done = 1'b1;
  end

endmodule
