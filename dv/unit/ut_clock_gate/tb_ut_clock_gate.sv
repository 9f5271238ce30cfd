// tb_ut_clock_gate: self-checking unit test of ut_clock_gate (behavioral form, as simulated).
// Runs tb_ut_clock_gate_case on a 2 ns and a 10 ns clock, each with its own seed
// (+UT_SEED), and ends with one line "RESULT: PASS ut_clock_gate" or
// "RESULT: FAIL ut_clock_gate: <reason>". A cycle watchdog fails the test if a case does not
// finish.
module tb_ut_clock_gate;

  localparam int NCASE = 2;
  localparam int WATCHDOG_CYC = 100000;
  localparam time WD_HALF = 1ns;

  logic        [NCASE-1:0] case_done;
  int unsigned             case_err  [NCASE];
  string                   case_msg  [NCASE];

  tb_ut_clock_gate_case #(
      .HALF(1000),
      .CASE_ID(0)
  ) u_case0 (
      .done  (case_done[0]),
      .errors(case_err[0])
  );
  tb_ut_clock_gate_case #(
      .HALF(5000),
      .CASE_ID(1)
  ) u_case1 (
      .done  (case_done[1]),
      .errors(case_err[1])
  );

  always_comb begin
    case_msg[0] = u_case0.first_err;
    case_msg[1] = u_case1.first_err;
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
      $display("RESULT: FAIL ut_clock_gate: %s", why);
      $fatal(1, "ut_clock_gate unit test failed");
    end else begin
      $display("RESULT: PASS ut_clock_gate");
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
