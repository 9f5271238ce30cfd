// ut_sched_rate_chk: assertions of the rate regulators, bound to ut_sched_rate.
// Bucket (the properties of the formal block dv/formal/ut_sched_rate): the empty room never
// exceeds the depth (the level never below zero) while the bucket is not held full; a pay
// never exceeds the level; the refill sum and the integer pay add fit their widths; a read
// pay and a write pay never name one channel in a cycle. Contract of the environment: a read
// grant or a data pop names a channel whose output was high in the cycle before; a read
// command follows a grant of its channel by one cycle; burst bytes at most BURST_BYTES; a
// held cycle only with the regulator on.
module ut_sched_rate_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
#(
    parameter int E_W   = 40,
    parameter int SUM_W = 42,
    parameter int INT_W = 20
) (
    input logic                              clk,
    input logic                              rst_n,
    // Only the fields named below of the structures are read.
    // verilator lint_off UNUSEDSIGNAL
    input rate_cfg_t   [NUM_CH-1:0]          regs_rate_cfg,
    input seq_grant_t                        sched_seq_grant,
    input logic                              seq_rd_valid,
    input rd_cmd_t                           seq_rd_cmd,
    input logic        [NUM_CH-1:0]          rate_sched_ok,
    input wrate_ev_t                       wr_rate_ev,
    input logic        [NUM_CH-1:0]          rate_wr_ok,
    input rate_ev_t                          rate_regs_ev,
    // verilator lint_on UNUSEDSIGNAL
    // design internals
    input logic        [NUM_CH-1:0][E_W-1:0] e_q,
    input logic        [NUM_CH-1:0][SUM_W-1:0] e_sum,
    input logic        [  CH_W-1:0]          k_q,
    input logic        [NUM_CH-1:0]          pay_hit_rd,
    input logic        [NUM_CH-1:0]          pay_hit_wr,
    input logic        [BBYTES_W-1:0]        pay_rd_bytes_q,
    input logic        [BBYTES_W-1:0]        pay_wr_bytes_q
);

  localparam int CMP_W = E_W + 2;

  // ---------------------------------------------------------------- environment contract
  logic [NUM_CH-1:0] sched_ok_prev_q;
  logic [NUM_CH-1:0] wr_ok_prev_q;
  // verilator lint_off UNUSEDSIGNAL
  seq_grant_t        grant_prev_q;  // its one-hot copy is not read
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_ok_prev_q <= '0;
      wr_ok_prev_q    <= '0;
      grant_prev_q    <= '0;
    end else begin
      sched_ok_prev_q <= rate_sched_ok;
      wr_ok_prev_q    <= rate_wr_ok;
      grant_prev_q    <= sched_seq_grant;
    end
  end

  a_rd_grant_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_seq_grant.valid |-> sched_ok_prev_q[sched_seq_grant.chan])
  else $error("ut_sched_rate: read grant of a channel its regulator held");

  a_wr_pop_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_rate_ev.pop && wr_rate_ev.data) |-> wr_ok_prev_q[wr_rate_ev.chan])
  else $error("ut_sched_rate: data pop of a channel its regulator held");

  a_rd_cmd_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rd_valid |-> (grant_prev_q.valid && (grant_prev_q.chan == seq_rd_cmd.chan)))
  else $error("ut_sched_rate: read command without a grant of its channel in the cycle before");

  a_bytes_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!seq_rd_valid || (int'(seq_rd_cmd.bytes) <= BURST_BYTES))
    && (!(wr_rate_ev.pop && wr_rate_ev.data) || (int'(wr_rate_ev.bytes) <= BURST_BYTES)))
  else $error("ut_sched_rate: burst bytes above BURST_BYTES");

  a_one_pay :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rate_regs_ev.rd_valid && rate_regs_ev.wr_valid
      && (rate_regs_ev.rd_chan == rate_regs_ev.wr_chan)))
  else $error("ut_sched_rate: a read pay and a write pay of one channel in one cycle");

  // ---------------------------------------------------------------- buckets
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    logic [CMP_W-1:0] depth_fx;  // depth x 2**RATE_FRAC
    logic [CMP_W-1:0] pay_fx;  // bytes paid in the pay stage x 2**RATE_FRAC

    always_comb begin
      depth_fx = (CMP_W'(regs_rate_cfg[c].thr) + CMP_W'(BURST_BYTES)) << RATE_FRAC;
      pay_fx   = CMP_W'(pay_hit_rd[c] ? pay_rd_bytes_q : pay_wr_bytes_q) << RATE_FRAC;
    end

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      !regs_rate_cfg[c].fill |-> (CMP_W'(e_q[c]) <= depth_fx))
    else $error("ut_sched_rate: bucket %0d below zero", c);

    a_pay_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((pay_hit_rd[c] || pay_hit_wr[c]) && !regs_rate_cfg[c].fill)
        |-> (CMP_W'(e_q[c]) + pay_fx <= depth_fx))
    else $error("ut_sched_rate: bucket %0d paid more than it held", c);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((k_q == CH_W'(c)) && !regs_rate_cfg[c].fill)
        |-> (e_sum[c][SUM_W-1] || (e_sum[c][SUM_W-2:E_W] == '0)))
    else $error("ut_sched_rate: refill sum of bucket %0d out of range", c);

    a_pay_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((pay_hit_rd[c] || pay_hit_wr[c]) && !regs_rate_cfg[c].fill)
        |-> ((CMP_W'(e_q[c][E_W-1-:INT_W]) + (pay_fx >> RATE_FRAC)) < CMP_W'(1 << INT_W)))
    else $error("ut_sched_rate: integer pay add of bucket %0d overflows", c);

    a_held_en :
    assert property (@(posedge clk) disable iff (!rst_n)
      rate_regs_ev.held[c] |-> $past(regs_rate_cfg[c].en))
    else $error("ut_sched_rate: held cycle of channel %0d with its regulator off", c);
  end

endmodule

bind ut_sched_rate ut_sched_rate_chk #(
    .E_W  (E_W),
    .SUM_W(SUM_W),
    .INT_W(INT_W)
) u_sched_rate_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_rate_cfg  (regs_rate_cfg),
    .sched_seq_grant(sched_seq_grant),
    .seq_rd_valid   (seq_rd_valid),
    .seq_rd_cmd     (seq_rd_cmd),
    .rate_sched_ok  (rate_sched_ok),
    .wr_rate_ev     (wr_rate_ev),
    .rate_wr_ok     (rate_wr_ok),
    .rate_regs_ev   (rate_regs_ev),
    .e_q            (e_q),
    .e_sum          (e_sum),
    .k_q            (k_q),
    .pay_hit_rd     (pay_hit_rd),
    .pay_hit_wr     (pay_hit_wr),
    .pay_rd_bytes_q (pay_rd_bytes_q),
    .pay_wr_bytes_q (pay_wr_bytes_q)
);
