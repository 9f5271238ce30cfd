// tb_ut_cdc_handshake: self-checking unit test of ut_cdc_handshake.
// Runs tb_ut_cdc_handshake_case with a 10 ns source and a 2 ns destination, the reverse,
// 6 ns against 6.3 ns (the phase sweeps), two 5 ns clocks a quarter period apart and 2 ns
// against 2.2 ns, with request and response widths from 1 to 64, each with its own seed
// (+UT_SEED), and ends with one line "RESULT: PASS ut_cdc_handshake" or
// "RESULT: FAIL ut_cdc_handshake: <reason>". A cycle watchdog fails the test if a case does
// not finish.
module tb_ut_cdc_handshake;

  localparam int NCASE = 5;
  localparam int WATCHDOG_CYC = 400000;
  localparam time WD_HALF = 1ns;

  logic        [NCASE-1:0] case_done;
  int unsigned             case_err  [NCASE];
  string                   case_msg  [NCASE];

  tb_ut_cdc_handshake_case #(
      .REQ_W(32),
      .RSP_W(32),
      .SRC_HALF(5000),
      .DST_HALF(1000),
      .DST_PHASE(300),
      .CASE_ID(0)
  ) u_case0 (
      .done  (case_done[0]),
      .errors(case_err[0])
  );
  tb_ut_cdc_handshake_case #(
      .REQ_W(32),
      .RSP_W(32),
      .SRC_HALF(1000),
      .DST_HALF(5000),
      .DST_PHASE(700),
      .CASE_ID(1)
  ) u_case1 (
      .done  (case_done[1]),
      .errors(case_err[1])
  );
  tb_ut_cdc_handshake_case #(
      .REQ_W(16),
      .RSP_W(8),
      .SRC_HALF(3000),
      .DST_HALF(3150),
      .DST_PHASE(100),
      .CASE_ID(2)
  ) u_case2 (
      .done  (case_done[2]),
      .errors(case_err[2])
  );
  tb_ut_cdc_handshake_case #(
      .REQ_W(1),
      .RSP_W(64),
      .SRC_HALF(2500),
      .DST_HALF(2500),
      .DST_PHASE(1250),
      .CASE_ID(3)
  ) u_case3 (
      .done  (case_done[3]),
      .errors(case_err[3])
  );
  tb_ut_cdc_handshake_case #(
      .REQ_W(64),
      .RSP_W(1),
      .SRC_HALF(1000),
      .DST_HALF(1100),
      .DST_PHASE(0),
      .CASE_ID(4)
  ) u_case4 (
      .done  (case_done[4]),
      .errors(case_err[4])
  );

  always_comb begin
    case_msg[0] = u_case0.first_err;
    case_msg[1] = u_case1.first_err;
    case_msg[2] = u_case2.first_err;
    case_msg[3] = u_case3.first_err;
    case_msg[4] = u_case4.first_err;
  end

  bit finished = 1'b0;

  task automatic finish_test(input bit timed_out);
    int unsigned total;
    int          first;
    string       why;
    if (finished) return;
    finished = 1'b1;
    total    = 0;
    first    = -1;
    why      = "";
    for (int i = 0; i < NCASE; i++) begin
      total += case_err[i];
      if (case_err[i] != 0 && first < 0) first = i;
    end
    if (timed_out) begin
      why = $sformatf("watchdog after %0d cycles, cases done %b", WATCHDOG_CYC, case_done);
    end
    if (total != 0) begin
      if (why != "") why = {why, "; "};
      why = {why, $sformatf("%0d errors, first %s", total, case_msg[first])};
    end
    if (why != "") begin
      $display("RESULT: FAIL ut_cdc_handshake: %s", why);
      $fatal(1, "ut_cdc_handshake unit test failed");
    end else begin
      $display("RESULT: PASS ut_cdc_handshake");
      $finish;
    end
  endtask

  initial begin : main
    wait (&case_done);
    #1ns;
    finish_test(1'b0);
  end

  initial begin : watchdog
    repeat (WATCHDOG_CYC) #(2 * WD_HALF);
    finish_test(1'b1);
  end

endmodule
