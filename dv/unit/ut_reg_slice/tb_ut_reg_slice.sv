// tb_ut_reg_slice: self-checking unit test of ut_reg_slice.
// Runs the random test of tb_ut_reg_slice_case on WIDTH 1, 8, 33 and 64 in parallel, each
// with its own clock and seed (+UT_SEED), and ends with one line
// "RESULT: PASS ut_reg_slice" or "RESULT: FAIL ut_reg_slice: <reason>". A cycle watchdog
// fails the test if a case does not finish.
module tb_ut_reg_slice;

  localparam int NCASE = 4;
  localparam int WATCHDOG_CYC = 20000;
  localparam time WD_HALF = 1ns;

  logic        [NCASE-1:0] case_done;
  int unsigned             case_err  [NCASE];
  string                   case_msg  [NCASE];

  tb_ut_reg_slice_case #(
      .WIDTH  (1),
      .CASE_ID(0)
  ) u_case0 (
      .done  (case_done[0]),
      .errors(case_err[0])
  );
  tb_ut_reg_slice_case #(
      .WIDTH  (8),
      .CASE_ID(1)
  ) u_case1 (
      .done  (case_done[1]),
      .errors(case_err[1])
  );
  tb_ut_reg_slice_case #(
      .WIDTH  (33),
      .CASE_ID(2)
  ) u_case2 (
      .done  (case_done[2]),
      .errors(case_err[2])
  );
  tb_ut_reg_slice_case #(
      .WIDTH  (64),
      .CASE_ID(3)
  ) u_case3 (
      .done  (case_done[3]),
      .errors(case_err[3])
  );

  always_comb begin
    case_msg[0] = u_case0.first_err;
    case_msg[1] = u_case1.first_err;
    case_msg[2] = u_case2.first_err;
    case_msg[3] = u_case3.first_err;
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
      $display("RESULT: FAIL ut_reg_slice: %s", why);
      $fatal(1, "ut_reg_slice unit test failed");
    end else begin
      $display("RESULT: PASS ut_reg_slice");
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
