// tb_ut_fifo: self-checking unit test of ut_fifo.
// Runs the random test of tb_ut_fifo_case on DEPTH 1, 2, 3, 5 and 8 (widths 7 to 32) in
// parallel, each with its own clock and seed (+UT_SEED), and ends with one line
// "RESULT: PASS ut_fifo" or "RESULT: FAIL ut_fifo: <reason>". A cycle watchdog fails the
// test if a case does not finish.
module tb_ut_fifo;

  localparam int NCASE = 5;
  localparam int WATCHDOG_CYC = 20000;
  localparam time WD_HALF = 1ns;

  logic        [NCASE-1:0] case_done;
  int unsigned             case_err  [NCASE];
  string                   case_msg  [NCASE];

  tb_ut_fifo_case #(
      .WIDTH  (8),
      .DEPTH  (1),
      .CASE_ID(0)
  ) u_case0 (
      .done  (case_done[0]),
      .errors(case_err[0])
  );
  tb_ut_fifo_case #(
      .WIDTH  (8),
      .DEPTH  (2),
      .CASE_ID(1)
  ) u_case1 (
      .done  (case_done[1]),
      .errors(case_err[1])
  );
  tb_ut_fifo_case #(
      .WIDTH  (16),
      .DEPTH  (3),
      .CASE_ID(2)
  ) u_case2 (
      .done  (case_done[2]),
      .errors(case_err[2])
  );
  tb_ut_fifo_case #(
      .WIDTH  (7),
      .DEPTH  (5),
      .CASE_ID(3)
  ) u_case3 (
      .done  (case_done[3]),
      .errors(case_err[3])
  );
  tb_ut_fifo_case #(
      .WIDTH  (32),
      .DEPTH  (8),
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
      $display("RESULT: FAIL ut_fifo: %s", why);
      $fatal(1, "ut_fifo unit test failed");
    end else begin
      $display("RESULT: PASS ut_fifo");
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
