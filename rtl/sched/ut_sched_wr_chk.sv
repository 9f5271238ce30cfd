// ut_sched_wr_chk: assertions of the AW arbiter, bound to ut_sched_wr.
// From the ports: every grant goes to a channel that requested in the cycle before; a
// request implies ready; a latency-class request makes the next grant a latency-class one;
// fairness by grants: while a channel requests without a break, the other latency-class
// channels (for a latency-class channel) or the other channels of its level take at most
// LAT_BOUND or LVL_BOUND grants before it; and by cycles: a channel that requests while no
// latency-class channel and no channel of a higher level requests is granted within
// CYC_BOUND such cycles, given the engine's mask of MASK_CYCLES cycles after each grant.
// From the internals: the winner select is one-hot and names the next grant.
module ut_sched_wr_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    // Only prio, weight and lat_class of the configuration are read.
    // verilator lint_off UNUSEDSIGNAL
    input chan_cfg_t [NUM_CH-1:0] regs_all_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [NUM_CH-1:0] wr_sched_req,
    input logic      [NUM_CH-1:0] wr_sched_ready,
    input grant_t                 sched_wr_grant,
    // design internals
    input grant_t                 grant_d,
    input logic      [NUM_CH-1:0] win_1h
);

  localparam int WEIGHT_MAX = (1 << $bits(regs_all_cfg[0].weight)) - 1;
  // The engine masks a granted channel while it is in the grant register and in its pop
  // stage: two cycles after each grant decision.
  localparam int MASK_CYCLES = 2;
  // Grants to others before a channel that requests without a break: each other
  // latency-class channel once; in a level, the turn in progress and one turn of each
  // channel between its holder and the waiting channel in round-robin order, each at most
  // WEIGHT_MAX grants.
  localparam int LAT_BOUND = NUM_CH - 1;
  localparam int LVL_BOUND = (NUM_CH - 1) * WEIGHT_MAX;
  localparam int CYC_BOUND = NUM_CH * (WEIGHT_MAX + 1) * (MASK_CYCLES + 1);
  localparam int WAIT_W = 16;

  // ---------------------------------------------------------------- grant rules
  logic [NUM_CH-1:0] req_q;  // requests of the cycle before
  logic [NUM_CH-1:0] lat_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q <= wr_sched_req;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) lat_mask[c] = regs_all_cfg[c].lat_class;
  end

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_wr_grant.valid |-> req_q[sched_wr_grant.chan])
  else $error("ut_sched_wr: grant to a channel that did not request in the cycle before");

  a_grant_chan_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_wr_grant.valid |-> (int'(sched_wr_grant.chan) < NUM_CH))
  else $error("ut_sched_wr: granted channel out of range");

  a_req_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_sched_req & ~wr_sched_ready) == '0)
  else $error("ut_sched_wr: a channel requests without being ready");

  a_win_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      win_1h
  ) && (grant_d.valid == (win_1h != '0)) && (!grant_d.valid || win_1h[grant_d.chan]))
  else $error("ut_sched_wr: grant select not one-hot or not matching the grant");

  a_lat_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((req_q & lat_mask) != '0) |->
      sched_wr_grant.valid && regs_all_cfg[sched_wr_grant.chan].lat_class)
  else $error("ut_sched_wr: a latency-class request did not take the next grant");

  // ---------------------------------------------------------------- fairness
  for (genvar c = 0; c < NUM_CH; c++) begin : g_fair
    logic              peer_grant;  // a grant to another channel of c's class or level
    logic              higher_req;  // a latency-class or higher-level channel requested
    logic [WAIT_W-1:0] grants_q;  // grants to peers while c requested without a break
    logic [WAIT_W-1:0] cycles_q;  // cycles c requested with no higher request

    always_comb begin
      logic [CH_W-1:0] g;
      g = sched_wr_grant.chan;
      peer_grant = sched_wr_grant.valid && (g != CH_W'(c))
                && (regs_all_cfg[g].lat_class == regs_all_cfg[c].lat_class)
                && (regs_all_cfg[c].lat_class || (regs_all_cfg[g].prio == regs_all_cfg[c].prio));
      higher_req = 1'b0;
      for (int o = 0; o < NUM_CH; o++) begin
        if (req_q[o] && !regs_all_cfg[c].lat_class
            && (regs_all_cfg[o].lat_class || (regs_all_cfg[o].prio > regs_all_cfg[c].prio))) begin
          higher_req = 1'b1;
        end
      end
    end

    // Both counters see the requests of the cycle before and the grant they decided.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grants_q <= '0;
        cycles_q <= '0;
      end else if (!req_q[c] || (sched_wr_grant.valid && sched_wr_grant.chan == CH_W'(c))) begin
        grants_q <= '0;
        cycles_q <= '0;
      end else begin
        if (peer_grant && grants_q != '1) grants_q <= grants_q + WAIT_W'(1);
        if (!higher_req && cycles_q != '1) cycles_q <= cycles_q + WAIT_W'(1);
      end
    end

    a_fair_grants :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(grants_q) <= (regs_all_cfg[c].lat_class ? LAT_BOUND : LVL_BOUND))
    else
      $error(
          "ut_sched_wr: channel %0d passed over by %0d grants of its class or level", c, grants_q
      );

    a_fair_cycles :
    assert property (@(posedge clk) disable iff (!rst_n) int'(cycles_q) <= CYC_BOUND)
    else $error("ut_sched_wr: channel %0d requested for %0d cycles without a grant", c, cycles_q);
  end

endmodule

bind ut_sched_wr ut_sched_wr_chk u_sched_wr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_all_cfg  (regs_all_cfg),
    .wr_sched_req  (wr_sched_req),
    .wr_sched_ready(wr_sched_ready),
    .sched_wr_grant(sched_wr_grant),
    .grant_d       (grant_d),
    .win_1h        (win_1h)
);
