// ut_sched_wr_fv: formal wrapper of the AW arbiter (proof harness). The write engine is
// free: ready is a free input, the request is ready minus a free mask (so a request always
// implies ready, the engine's contract, and a ready channel may be masked for any number of
// cycles); the configuration is a free constant and a tracked channel is a free constant.
// Proved: every grant names a channel that requested in the cycle before; one winner per
// cycle (the one-hot select names the next grant); a latency-class request makes the next
// grant a latency-class grant; fairness by grants: while the tracked channel requests
// without a break, the other latency-class channels (it in the latency class) take at most
// NUM_CH - 1 grants before it, the other channels of its level at most (NUM_CH - 1) x 15.
// With UT_FV_NO_FAIR the fairness property is left out; with UT_FV_INDUCTION the turn
// invariants are added (and proved) so that k-induction closes. Each property is one
// clocked expression, the form that the formal front end accepts.
// Assumption: the first cycle is a reset cycle; reset may come again at any time.
module ut_sched_wr_fv
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    // configuration and tracked channel, taken in the first cycle and constant afterwards
    input chan_cfg_t [NUM_CH-1:0] cfg_in,
    input logic      [  CH_W-1:0] trk_in,
    // write engine
    input logic      [NUM_CH-1:0] ready_in,  // work and room
    input logic      [NUM_CH-1:0] mask_in    // channels the engine masks now
);

  localparam int WEIGHT_MAX = (1 << $bits(cfg_in[0].weight)) - 1;
  localparam int LAT_BOUND = NUM_CH - 1;
  localparam int LVL_BOUND = (NUM_CH - 1) * WEIGHT_MAX;
  localparam int CNT_W = $clog2(LVL_BOUND + 2);

  // ---------------------------------------------------------------- initial reset
  // Formal initial state only: the first cycle of every trace is a reset cycle.
  logic fv_first_q = 1'b1;

  always_ff @(posedge clk) begin
    fv_first_q <= 1'b0;
  end

  m_first_reset :
  assume property (@(posedge clk) !fv_first_q || !rst_n);

  // ---------------------------------------------------------------- constants
  chan_cfg_t [NUM_CH-1:0] cfg_q;
  logic      [  CH_W-1:0] trk_q;

  always_ff @(posedge clk) begin
    if (fv_first_q) begin
      cfg_q <= cfg_in;
      trk_q <= trk_in;
    end
  end

  m_trk_range :
  assume property (@(posedge clk) int'(trk_q) < NUM_CH);

  // ---------------------------------------------------------------- design under proof
  logic   [NUM_CH-1:0] req;
  grant_t              grant;

  assign req = ready_in & ~mask_in;

  ut_sched_wr u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_all_cfg  (cfg_q),
      .wr_sched_req  (req),
      .wr_sched_ready(ready_in),
      .sched_wr_grant(grant)
  );

  // ---------------------------------------------------------------- reference
  logic [NUM_CH-1:0] req_q;
  logic [NUM_CH-1:0] lat_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q <= req;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) lat_mask[c] = cfg_q[c].lat_class;
  end

  // Grants to peers of the tracked channel (its class, and for a bulk channel its level)
  // while it requested without a break; the counter sees the requests of the cycle before
  // and the grant they decided.
  logic             peer_grant;
  logic             trk_lat;
  logic [CNT_W-1:0] grants_q;

  always_comb begin
    trk_lat = cfg_q[trk_q].lat_class;
    peer_grant = grant.valid && (grant.chan != trk_q)
              && (cfg_q[grant.chan].lat_class == trk_lat)
              && (trk_lat || (cfg_q[grant.chan].prio == cfg_q[trk_q].prio));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants_q <= '0;
    end else if (!req_q[trk_q] || (grant.valid && (grant.chan == trk_q))) begin
      grants_q <= '0;
    end else if (peer_grant && (grants_q != '1)) begin
      grants_q <= grants_q + CNT_W'(1);
    end
  end

  // ---------------------------------------------------------------- properties
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !grant.valid || req_q[grant.chan]);

  a_win_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) ($countones(
      u_dut.win_1h
  ) <= 1) && (u_dut.grant_d.valid == (u_dut.win_1h != '0)) &&
      (!u_dut.grant_d.valid || u_dut.win_1h[u_dut.grant_d.chan]));

  a_lat_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((req_q & lat_mask) == '0) || (grant.valid && cfg_q[grant.chan].lat_class));

`ifndef UT_FV_NO_FAIR
  a_fair_grants :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(grants_q) <= (trk_lat ? LAT_BOUND : LVL_BOUND));

`endif

  // ---------------------------------------------------------------- induction invariants
`ifdef UT_FV_INDUCTION
  // The weighted round-robin turn of each level names its holder by a one-hot vector and
  // by its index; the two agree.
  localparam int NUM_LVL = 1 << $bits(cfg_in[0].prio);

  for (genvar l = 0; l < NUM_LVL; l++) begin : g_lvl_inv
    i_turn_holder :
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.u_arb.g_lvl[l].u_wrr.turn_valid_q
        || (u_dut.u_arb.g_lvl[l].u_wrr.turn_holder_q
            == (NUM_CH'(1) << u_dut.u_arb.g_lvl[l].u_wrr.turn_idx_q)));
  end
`endif

  // ---------------------------------------------------------------- reachability
  // A bulk channel waits while peers of its level take a full turn of 15 grants.
  c_wait_turn :
  cover property (@(posedge clk) disable iff (!rst_n) !trk_lat && (int'(grants_q) >= WEIGHT_MAX));

  c_lat_wait :
  cover property (@(posedge clk) disable iff (!rst_n) trk_lat && (int'(grants_q) == LAT_BOUND));

endmodule
