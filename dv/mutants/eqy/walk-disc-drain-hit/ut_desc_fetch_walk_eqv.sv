// ut_desc_fetch_walk_eqv: equivalence miter of the mutant walk-disc-drain-hit (proof
// harness). The product's ring walkers ut_desc_fetch_walk and ut_desc_fetch_walk_mut, the
// copy with the mutant's one-line fault that the proof's runner writes from
// dv/mutants/mutants.list, get the same inputs, all free but for the rules of the units
// around the walker, assumed here:
// - channel controller (Channel controller, "States and transitions", Idle; Descriptor
//   fetcher, "Busy vector"): a channel's drain falls, or its ring reset comes, only after
//   its busy vector, which includes the walker's reservations, was clear in the two cycles
//   before; the ring reset follows a drain (ABORTING) and is one cycle long; accept is
//   never high with drain;
// - assembler (Descriptor fetcher, "Assembly and early checks"): a completion names a channel
//   with a reservation (every completed descriptor returns one), at most one per cycle.
// Asserted in every cycle out of reset: every output of the copy equals the product's (the
// AR, the grant's channel and the error event while valid), the discard flags as the
// assembler reads them (a channel's discard flag, drain or ring reset).
// Assumption: the first cycle is a reset cycle; reset may come again at any time.
module ut_desc_fetch_walk_eqv
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input chan_cfg_t [ NUM_CH-1:0]            regs_all_cfg,
    input chan_cmd_t [ NUM_CH-1:0]            ctl_all_cmd,
    input logic                               poll_on,
    input logic      [TIMER_W-1:0]            poll_last,
    input logic                               tick,
    input logic                               regs_fetch_db_valid,
    input doorbell_t                          regs_fetch_db,
    input logic      [ NUM_CH-1:0][OCC_W-1:0] store_walk_cnt,
    input cmp_t                               asm_walk_cmp,
    input logic                               r_last_hs,
    input logic                               dar_ready
);

  // ---------------------------------------------------------------- initial reset
  logic fv_first_q = 1'b1;

  always_ff @(posedge clk) begin
    fv_first_q <= 1'b0;
  end

  m_first_reset :
  assume property (@(posedge clk) !fv_first_q || !rst_n);

  // ---------------------------------------------------------------- the two walkers
  logic                                p_dar_valid;
  axi_ax_t                             p_dar;
  logic       [NUM_CH-1:0][PIDX_W-1:0] p_cons;
  logic       [NUM_CH-1:0]             p_discard;
  logic       [NUM_CH-1:0][ OCC_W-1:0] p_res;
  logic       [INFL_W-1:0]             p_inflight;
  logic                                p_gnt_valid;
  logic       [  CH_W-1:0]             p_gnt_chan;
  logic       [NUM_CH-1:0]             p_own_miss;
  logic                                p_err_valid;
  err_event_t                          p_err;
  logic                                m_dar_valid;
  axi_ax_t                             m_dar;
  logic       [NUM_CH-1:0][PIDX_W-1:0] m_cons;
  logic       [NUM_CH-1:0]             m_discard;
  logic       [NUM_CH-1:0][ OCC_W-1:0] m_res;
  logic       [INFL_W-1:0]             m_inflight;
  logic                                m_gnt_valid;
  logic       [  CH_W-1:0]             m_gnt_chan;
  logic       [NUM_CH-1:0]             m_own_miss;
  logic                                m_err_valid;
  err_event_t                          m_err;

  ut_desc_fetch_walk u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_all_cfg       (regs_all_cfg),
      .ctl_all_cmd        (ctl_all_cmd),
      .poll_on            (poll_on),
      .poll_last          (poll_last),
      .tick               (tick),
      .regs_fetch_db_valid(regs_fetch_db_valid),
      .regs_fetch_db      (regs_fetch_db),
      .store_walk_cnt     (store_walk_cnt),
      .asm_walk_cmp       (asm_walk_cmp),
      .r_last_hs          (r_last_hs),
      .fetch_dar_valid    (p_dar_valid),
      .dar_ready          (dar_ready),
      .fetch_dar          (p_dar),
      .walk_cons          (p_cons),
      .walk_discard       (p_discard),
      .walk_res           (p_res),
      .walk_inflight      (p_inflight),
      .walk_gnt_valid     (p_gnt_valid),
      .walk_gnt_chan      (p_gnt_chan),
      .walk_own_miss      (p_own_miss),
      .walk_err_valid     (p_err_valid),
      .walk_err           (p_err)
  );

  ut_desc_fetch_walk_mut u_mut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_all_cfg       (regs_all_cfg),
      .ctl_all_cmd        (ctl_all_cmd),
      .poll_on            (poll_on),
      .poll_last          (poll_last),
      .tick               (tick),
      .regs_fetch_db_valid(regs_fetch_db_valid),
      .regs_fetch_db      (regs_fetch_db),
      .store_walk_cnt     (store_walk_cnt),
      .asm_walk_cmp       (asm_walk_cmp),
      .r_last_hs          (r_last_hs),
      .fetch_dar_valid    (m_dar_valid),
      .dar_ready          (dar_ready),
      .fetch_dar          (m_dar),
      .walk_cons          (m_cons),
      .walk_discard       (m_discard),
      .walk_res           (m_res),
      .walk_inflight      (m_inflight),
      .walk_gnt_valid     (m_gnt_valid),
      .walk_gnt_chan      (m_gnt_chan),
      .walk_own_miss      (m_own_miss),
      .walk_err_valid     (m_err_valid),
      .walk_err           (m_err)
  );

  // ---------------------------------------------------------------- environment
  logic [NUM_CH-1:0] drain_q;  // drain of the previous cycle
  logic [NUM_CH-1:0] idle_q;  // no reservation in the previous cycle
  logic [NUM_CH-1:0] idle_qq;  // ... and in the cycle before

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
      idle_q  <= '1;
      idle_qq <= '1;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        drain_q[c] <= ctl_all_cmd[c].drain;
        idle_q[c]  <= (p_res[c] == '0);
      end
      idle_qq <= idle_q;
    end
  end

  logic env_ok;

  always_comb begin
    env_ok = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      if (drain_q[c] && !ctl_all_cmd[c].drain) env_ok = env_ok && idle_q[c] && idle_qq[c];
      if (ctl_all_cmd[c].ring_reset) begin
        env_ok = env_ok && drain_q[c] && !ctl_all_cmd[c].drain && idle_q[c] && idle_qq[c];
      end
      if (ctl_all_cmd[c].accept) env_ok = env_ok && !ctl_all_cmd[c].drain;
    end
    if (asm_walk_cmp.valid) env_ok = env_ok && (p_res[asm_walk_cmp.chan] != '0);
  end

  m_env :
  assume property (@(posedge clk) disable iff (!rst_n) env_ok);

  // ---------------------------------------------------------------- miter
  logic [NUM_CH-1:0] p_asm_discard;  // the assembler's discard condition per channel
  logic [NUM_CH-1:0] m_asm_discard;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      p_asm_discard[c] = p_discard[c] || ctl_all_cmd[c].drain || ctl_all_cmd[c].ring_reset;
      m_asm_discard[c] = m_discard[c] || ctl_all_cmd[c].drain || ctl_all_cmd[c].ring_reset;
    end
  end

  a_eqv_discard :
  assert property (@(posedge clk) disable iff (!rst_n) m_asm_discard == p_asm_discard);

  // The AR and the error event are datapath registers: compared while valid.
  a_eqv_dar :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_dar_valid == p_dar_valid) && (!p_dar_valid || (m_dar == p_dar)));

  a_eqv_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_cons == p_cons) && (m_res == p_res) && (m_inflight == p_inflight));

  a_eqv_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_gnt_valid == p_gnt_valid) && (!p_gnt_valid || (m_gnt_chan == p_gnt_chan)));

  a_eqv_events :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_own_miss == p_own_miss) && (m_err_valid == p_err_valid) &&
    (!p_err_valid || (m_err == p_err)));

endmodule
