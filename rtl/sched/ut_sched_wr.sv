// ut_sched_wr: AW arbiter of the write engine: one registered grant per cycle among the
// channels with a complete head slot (S2MM and MM2MM channels alike: the request vector
// does not depend on the direction or on the writer that filled the slot). Latency class
// first (round-robin among its requesters), then priority levels 3 to 0, weighted
// round-robin inside a level with the read scheduler's turn rule (arbitration core
// ut_sched_arb: ut_rr_arb and ut_sched_wrr).
// wr_sched_req is the engine's eligibility (it masks a channel while it is in the grant
// register or in its pop stage); wr_sched_ready is the same without that mask, so a turn
// survives its holder's masked cycles. Every grant goes to a channel that requested in the
// cycle before. Latency: wr_sched_req in cycle X, grant visible in X+1 (one register); no
// ready: the engine takes every grant (its pop stage pops the channel's head slot).
module ut_sched_wr
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Only prio, weight and lat_class of the configuration are read.
    // verilator lint_off UNUSEDSIGNAL
    input  chan_cfg_t [NUM_CH-1:0] regs_all_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // write engine
    input  logic      [NUM_CH-1:0] wr_sched_req,    // eligible now (masked in the pipeline)
    input  logic      [NUM_CH-1:0] wr_sched_ready,  // work and room, mask ignored
    output grant_t                 sched_wr_grant   // registered
);

  // ---------------------------------------------------------------- arbitration
  grant_t              grant_d;
  logic   [NUM_CH-1:0] win_1h;  // granted channel, one-hot or zero

  ut_sched_arb u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs_all_cfg(regs_all_cfg),
      .elig        (wr_sched_req),
      .ready       (wr_sched_ready),
      .grant_next  (grant_d),
      .grant_1h    (win_1h)
  );

  // ---------------------------------------------------------------- grant register
  grant_t grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant_d;
    end
  end

  assign sched_wr_grant = grant_q;

endmodule
