// ut_sched_arb: arbitration core of the channel schedulers (read grants in ut_sched, AW
// grants in ut_sched_wr). Latency-class channels first, round-robin among them (ut_rr_arb);
// then priority levels 3 to 0, weighted round-robin inside a level (ut_sched_wrr). The
// highest level with a candidate gives the grant.
// Combinational (latency 0): grant_next and grant_1h follow from elig, ready and the
// arbiters' pointer and turn registers; the parent registers grant_next. Every valid
// grant_next is taken (the arbiters advance on it), so the parent must load it.
// elig: requests that may be granted now; ready: the same without the parent's pipeline
// mask (the weighted turn survives the masked cycles of its holder).
module ut_sched_arb
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Only prio, weight and lat_class of the configuration are read.
    // verilator lint_off UNUSEDSIGNAL
    input  chan_cfg_t [NUM_CH-1:0] regs_all_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // requests
    input  logic      [NUM_CH-1:0] elig,          // may be granted now
    input  logic      [NUM_CH-1:0] ready,         // work and resources, mask ignored
    // next grant
    output grant_t                 grant_next,
    output logic      [NUM_CH-1:0] grant_1h       // granted channel, one-hot or zero
);

  // ---------------------------------------------------------------- constants
  localparam int PRIO_W = $bits(regs_all_cfg[0].prio);
  localparam int NUM_PRIO = 1 << PRIO_W;
  localparam int WEIGHT_W = $bits(regs_all_cfg[0].weight);

  // ---------------------------------------------------------------- latency class
  logic [NUM_CH-1:0] lat_member;
  logic              lat_valid;
  logic [NUM_CH-1:0] lat_grant;
  logic [  CH_W-1:0] lat_idx;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      lat_member[c] = regs_all_cfg[c].lat_class;
    end
  end

  ut_rr_arb #(
      .N(NUM_CH)
  ) u_lat_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (elig & lat_member),
      .advance    (lat_valid),
      .grant_valid(lat_valid),
      .grant      (lat_grant),
      .grant_idx  (lat_idx)
  );

  // ---------------------------------------------------------------- priority levels
  logic [  NUM_CH-1:0][WEIGHT_W-1:0] cfg_weight;
  logic [NUM_PRIO-1:0][  NUM_CH-1:0] lvl_member;
  logic [NUM_PRIO-1:0]               lvl_take;
  logic [NUM_PRIO-1:0]               lvl_valid;
  logic [NUM_PRIO-1:0][  NUM_CH-1:0] lvl_cand;
  logic [NUM_PRIO-1:0][    CH_W-1:0] lvl_idx;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      cfg_weight[c] = regs_all_cfg[c].weight;
      for (int l = 0; l < NUM_PRIO; l++) begin
        lvl_member[l][c] = !regs_all_cfg[c].lat_class && (regs_all_cfg[c].prio == PRIO_W'(l));
      end
    end
  end

  for (genvar l = 0; l < NUM_PRIO; l++) begin : g_lvl
    ut_sched_wrr #(
        .N       (NUM_CH),
        .WEIGHT_W(WEIGHT_W)
    ) u_wrr (
        .clk       (clk),
        .rst_n     (rst_n),
        .req       (elig & lvl_member[l]),
        .ready     (ready & lvl_member[l]),
        .weight    (cfg_weight),
        .take      (lvl_take[l]),
        .cand_valid(lvl_valid[l]),
        .cand      (lvl_cand[l]),
        .cand_idx  (lvl_idx[l])
    );
  end

  // ---------------------------------------------------------------- level select
  always_comb begin
    grant_next = '0;
    grant_1h   = '0;
    lvl_take   = '0;
    if (lat_valid) begin
      grant_next.valid = 1'b1;
      grant_next.chan  = lat_idx;
      grant_1h         = lat_grant;
    end else begin
      for (int l = NUM_PRIO - 1; l >= 0; l--) begin
        if (lvl_valid[l] && !grant_next.valid) begin
          grant_next.valid = 1'b1;
          grant_next.chan  = lvl_idx[l];
          grant_1h         = lvl_cand[l];
          lvl_take[l]      = 1'b1;
        end
      end
    end
  end

endmodule
