// ut_desc_fetch_walk_chk: assertions of the ring walkers, bound to ut_desc_fetch_walk.
// The fetch grant is one-hot, matches its index and carries 1 to PREFETCH descriptors;
// a grant only when the grant register is free; every completed descriptor returns a
// reservation; reservations and fetches in flight never overflow or underflow. Read-error
// retry: no grant of a waiting channel; the wait ends by the ERR_RETRY_TICKS-th tick (ticks
// counted here), not before it without a doorbell, and in the cycle after the channel does
// not accept.
module ut_desc_fetch_walk_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    // design internals
    // verilator lint_off UNUSEDSIGNAL
    input logic                              fire,
    input logic      [NUM_CH-1:0]            grant,
    input logic      [  CH_W-1:0]            grant_idx,
    input logic      [NUM_CH-1:0][OCC_W-1:0] n_q,
    input logic      [NUM_CH-1:0][OCC_W-1:0] res_q,
    input logic                              gnt_valid_q,
    input cmp_t                              asm_walk_cmp,
    input logic      [INFL_W-1:0]            infl_q,
    input logic                              r_last_hs,
    input logic      [NUM_CH-1:0]            wait_err,
    input chan_cmd_t [NUM_CH-1:0]            ctl_all_cmd,
    input logic                              regs_fetch_db_valid,
    input doorbell_t                         regs_fetch_db,
    input logic                              tick
    // verilator lint_on UNUSEDSIGNAL
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      grant
  ) && (fire == (grant != '0)) && (!fire || grant[grant_idx]))
  else $error("fetch grant not one-hot or not matching its index");

  a_grant_n :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire |-> (n_q[grant_idx] != '0) && (32'(n_q[grant_idx]) <= PREFETCH)
             && (32'(n_q[grant_idx]) + 32'(res_q[grant_idx]) <= PREFETCH))
  else $error("fetch grant of 0 or more than the free prefetch entries");

  a_grant_reg_free :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !gnt_valid_q)
  else $error("fetch grant while the grant register is full");

  a_cmp_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    asm_walk_cmp.valid |-> (res_q[asm_walk_cmp.chan] != '0))
  else $error("descriptor completed without a reservation");

  a_infl_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    (r_last_hs |-> (infl_q != '0)) and (fire |-> (32'(infl_q) < FETCH_INFLIGHT)))
  else $error("fetches in flight count overflows or underflows");

  // ---------------------------------------------------------------- read-error retry
  localparam int RT_W = TIMER_W + 1;

  a_err_wait_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !wait_err[grant_idx])
  else $error("fetch granted to a channel waiting after a read error");

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    logic            db_hit;
    logic            rerr;
    logic [RT_W-1:0] ticks_q;  // ticks in the cycles of the wait so far

    assign db_hit = regs_fetch_db_valid && (regs_fetch_db.chan == CH_W'(c));
    assign rerr = asm_walk_cmp.valid && (asm_walk_cmp.chan == CH_W'(c))
                  && (asm_walk_cmp.kind == CMP_RERR);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ticks_q <= '0;
      end else if (!wait_err[c] || rerr) begin
        ticks_q <= '0;
      end else if (tick && (ticks_q != '1)) begin
        ticks_q <= ticks_q + RT_W'(1);
      end
    end

    a_err_retry_late :
    assert property (@(posedge clk) disable iff (!rst_n)
      wait_err[c] |-> (32'(ticks_q) < ERR_RETRY_TICKS))
    else $error("channel %0d waits after a read error beyond the retry interval", c);

    a_err_retry_early :
    assert property (@(posedge clk) disable iff (!rst_n)
      wait_err[c] && ctl_all_cmd[c].accept && !db_hit && !rerr && !ctl_all_cmd[c].ring_reset
        && !(tick && (32'(ticks_q) == ERR_RETRY_TICKS - 1)) |=> wait_err[c])
    else $error("channel %0d retries a read error before the interval without a doorbell", c);

    a_err_wait_resume :
    assert property (@(posedge clk) disable iff (!rst_n)
      wait_err[c] && !ctl_all_cmd[c].accept && !rerr |=> !wait_err[c])
    else $error("channel %0d keeps its read-error wait while it does not accept", c);
  end

endmodule

bind ut_desc_fetch_walk ut_desc_fetch_walk_chk u_desc_fetch_walk_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .fire               (fire),
    .grant              (grant),
    .grant_idx          (grant_idx),
    .n_q                (n_q),
    .res_q              (res_q),
    .gnt_valid_q        (gnt_valid_q),
    .asm_walk_cmp       (asm_walk_cmp),
    .infl_q             (infl_q),
    .r_last_hs          (r_last_hs),
    .wait_err           (wait_err),
    .ctl_all_cmd        (ctl_all_cmd),
    .regs_fetch_db_valid(regs_fetch_db_valid),
    .regs_fetch_db      (regs_fetch_db),
    .tick               (tick)
);
