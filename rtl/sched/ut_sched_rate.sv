// ut_sched_rate: per-channel token-bucket rate regulators. Each bucket keeps its empty room
// E = depth - level (units of 2**-RATE_FRAC byte). A channel's regulated burst (read for
// MM2S and MM2MM, write for S2MM) may go when E <= thr x 2**RATE_FRAC (the level holds
// BURST_BYTES) and no burst of the channel is between its grant and its pay; the burst pays
// its actual bytes in the pay stage. Refill: one channel per cycle (counter k), NUM_CH x
// RATE, paid bytes first, saturated at the depth (E >= 0); other channels' pays add to the
// integer part of E. Pipeline: grant or AW pop visible in X+1, pre-pay in X+2 (read command;
// the registered pop event), pay stage X+3, level in X+4, outputs from it in X+5; outputs
// are low for the channel in X+2 to X+4. Outputs and counter events are registered; no
// handshake (the outputs are eligibility terms, the events one-cycle pulses).
module ut_sched_rate
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Only dir of the configuration is read.
    // verilator lint_off UNUSEDSIGNAL
    input  chan_cfg_t [NUM_CH-1:0] regs_all_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  rate_cfg_t [NUM_CH-1:0] regs_rate_cfg,
    // read side: scheduler and sequencer
    input  logic      [NUM_CH-1:0] seq_sched_pending,
    input  logic      [NUM_CH-1:0] seq_sched_busy,
    // Only valid and chan of the grant are read.
    // verilator lint_off UNUSEDSIGNAL
    input  seq_grant_t             sched_seq_grant,
    input  logic                   seq_rd_valid,
    input  rd_cmd_t                seq_rd_cmd,
    // verilator lint_on UNUSEDSIGNAL
    output logic      [NUM_CH-1:0] rate_sched_ok,     // registered
    // write side: AW arbiter of the write engine
    input  wrate_ev_t            wr_rate_ev,        // pop stage, not registered
    output logic      [NUM_CH-1:0] rate_wr_ok,        // registered
    // counters of the register bank
    output rate_ev_t               rate_regs_ev       // registered
);

  // ---------------------------------------------------------------- sizes and checks
  localparam int N_LOG = $clog2(NUM_CH);
  localparam int E_W = RATE_DEPTH_W + RATE_FRAC;  // empty room, up to the depth
  localparam int SUM_W = E_W + 2;  // signed refill operand and sum
  localparam int INT_W = RATE_DEPTH_W;  // integer part of E

  if (NUM_CH < 2 || NUM_CH != (1 << N_LOG)) begin : g_chk_num_ch
    $fatal(1, "ut_sched_rate: NUM_CH must be a power of two, at least 2 (refill shift)");
  end
  if (RATE_W + N_LOG >= SUM_W - 1 || BBYTES_W > INT_W || BURST_BYTES >= (1 << INT_W))
  begin : g_chk_widths
    $fatal(1, "ut_sched_rate: refill operand or burst bytes do not fit the bucket widths");
  end

  // ---------------------------------------------------------------- write-side pop event
  // Registered first (the pop stage's lookups are a long path); it is the write side's
  // pre-pay. MM2MM write bursts are not regulated and do not pay.
  logic                wr_pop_q;
  logic                wr_data_q;
  logic [    CH_W-1:0] wr_chan_q;
  logic [BBYTES_W-1:0] wr_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pop_q  <= 1'b0;
      wr_data_q <= 1'b0;
    end else begin
      wr_pop_q  <= wr_rate_ev.pop;
      wr_data_q <= wr_rate_ev.pop && wr_rate_ev.data;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_rate_ev.pop) begin
      wr_chan_q  <= wr_rate_ev.chan;
      wr_bytes_q <= wr_rate_ev.bytes;
    end
  end

  // ---------------------------------------------------------------- pre-pay (cycle P)
  logic                pre_rd_valid;
  logic [    CH_W-1:0] pre_rd_chan;
  logic [BBYTES_W-1:0] pre_rd_bytes;
  logic                pre_wr_valid;
  logic [    CH_W-1:0] pre_wr_chan;
  logic [BBYTES_W-1:0] pre_wr_bytes;

  always_comb begin
    pre_rd_valid = seq_rd_valid;
    pre_rd_chan  = seq_rd_cmd.chan;
    pre_rd_bytes = seq_rd_cmd.bytes;
    pre_wr_valid = wr_data_q && (regs_all_cfg[wr_chan_q].dir == DIR_S2MM);
    pre_wr_chan  = wr_chan_q;
    pre_wr_bytes = wr_bytes_q;
  end

  // ---------------------------------------------------------------- refill operand
  // The refill channel of the next cycle (the pay stage) is k_q + 1; its operand, computed
  // here, holds the bytes it pays in that stage (read and write pays never name one
  // channel), so the pay stage is one add: E + op, saturated at 0 (the depth).
  logic [    CH_W-1:0] k_q;  // refill channel of the pay stage
  logic [    CH_W-1:0] k_next;  // refill channel of the next cycle, a flop (k_q + 1)
  logic [BBYTES_W-1:0] op_pay;
  logic [   SUM_W-1:0] op_d;
  logic [   SUM_W-1:0] op_q;  // signed: paid bytes x 2**RATE_FRAC - NUM_CH x RATE

  always_comb begin
    op_pay = '0;
    if (pre_rd_valid && (pre_rd_chan == k_next)) op_pay = pre_rd_bytes;
    if (pre_wr_valid && (pre_wr_chan == k_next)) op_pay = pre_wr_bytes;
    op_d = (SUM_W'(op_pay) << RATE_FRAC) - (SUM_W'(regs_rate_cfg[k_next].rate) << N_LOG);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_q    <= '0;
      k_next <= CH_W'(1);
      op_q   <= '0;
    end else begin
      k_q    <= k_next;
      k_next <= k_next + 1'b1;
      op_q   <= op_d;
    end
  end

  // ---------------------------------------------------------------- pay stage (P+1)
  logic                pay_rd_valid_q;
  logic [    CH_W-1:0] pay_rd_chan_q;
  logic [BBYTES_W-1:0] pay_rd_bytes_q;
  logic                pay_wr_valid_q;
  logic [    CH_W-1:0] pay_wr_chan_q;
  logic [BBYTES_W-1:0] pay_wr_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_rd_valid_q <= 1'b0;
      pay_wr_valid_q <= 1'b0;
    end else begin
      pay_rd_valid_q <= pre_rd_valid;
      pay_wr_valid_q <= pre_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pre_rd_valid) begin
      pay_rd_chan_q  <= pre_rd_chan;
      pay_rd_bytes_q <= pre_rd_bytes;
    end
    if (pre_wr_valid) begin
      pay_wr_chan_q  <= pre_wr_chan;
      pay_wr_bytes_q <= pre_wr_bytes;
    end
  end

  // Per channel, in priority order: held full; the refill (with its own pay in op_q); a pay
  // on the integer part (no fraction, no saturation: the level before a pay holds at least
  // BURST_BYTES, proved in the formal block).
  logic [NUM_CH-1:0][  E_W-1:0] e_q;
  logic [NUM_CH-1:0][  E_W-1:0] e_d;
  logic [NUM_CH-1:0]            e_en;
  logic [NUM_CH-1:0][SUM_W-1:0] e_sum;  // refill sum, signed (used for channel k_q)
  logic [NUM_CH-1:0]            pay_hit_rd;
  logic [NUM_CH-1:0]            pay_hit_wr;
  logic [NUM_CH-1:0][INT_W-1:0] e_paid_int;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      pay_hit_rd[c] = pay_rd_valid_q && (pay_rd_chan_q == CH_W'(c));
      pay_hit_wr[c] = pay_wr_valid_q && (pay_wr_chan_q == CH_W'(c));
      e_sum[c] = SUM_W'(e_q[c]) + op_q;
      e_paid_int[c] = e_q[c][E_W-1-:INT_W]
          + (pay_hit_rd[c] ? INT_W'(pay_rd_bytes_q) : INT_W'(pay_wr_bytes_q));
      e_en[c] = 1'b1;
      if (regs_rate_cfg[c].fill) begin
        e_d[c] = '0;
      end else if (k_q == CH_W'(c)) begin
        e_d[c] = e_sum[c][SUM_W-1] ? '0 : e_sum[c][E_W-1:0];
      end else if (pay_hit_rd[c] || pay_hit_wr[c]) begin
        e_d[c] = {e_paid_int[c], e_q[c][RATE_FRAC-1:0]};
      end else begin
        e_d[c]  = e_q[c];
        e_en[c] = 1'b0;
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_bucket
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        e_q[c] <= '0;
      end else if (e_en[c]) begin
        e_q[c] <= e_d[c];
      end
    end
  end

  // ---------------------------------------------------------------- outputs
  // The level holds BURST_BYTES: E <= thr x 2**RATE_FRAC (integer part below thr, or equal
  // with no fraction). A channel is masked from its grant or pop until its pay is in e_q:
  // the grant register or pop (X+1), the pre-pay (X+2), the pay stage (X+3).
  logic [NUM_CH-1:0] bucket_ok;
  logic [NUM_CH-1:0] pay_busy;
  logic [NUM_CH-1:0] ok_d;
  logic [NUM_CH-1:0] s2mm;
  logic [NUM_CH-1:0] sched_ok_q;
  logic [NUM_CH-1:0] wr_ok_q;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      s2mm[c] = (regs_all_cfg[c].dir == DIR_S2MM);
      bucket_ok[c] = (e_q[c][E_W-1-:INT_W] < regs_rate_cfg[c].thr)
          || ((e_q[c][E_W-1-:INT_W] == regs_rate_cfg[c].thr) && (e_q[c][RATE_FRAC-1:0] == '0));
      pay_busy[c] = (sched_seq_grant.valid && (sched_seq_grant.chan == CH_W'(c)))
          || (seq_rd_valid && (seq_rd_cmd.chan == CH_W'(c)))
          || pay_hit_rd[c]
          || (wr_rate_ev.pop && (wr_rate_ev.chan == CH_W'(c)))
          || (wr_pop_q && (wr_chan_q == CH_W'(c)))
          || pay_hit_wr[c];
      ok_d[c] = !regs_rate_cfg[c].en || (bucket_ok[c] && !pay_busy[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_ok_q <= '1;
      wr_ok_q    <= '1;
    end else begin
      sched_ok_q <= ok_d;
      wr_ok_q    <= ok_d | ~s2mm;
    end
  end

  assign rate_sched_ok = sched_ok_q;
  assign rate_wr_ok    = wr_ok_q;

  // ---------------------------------------------------------------- counter events
  // Held: enabled, a burst to issue on the regulated side (read: pending and not in the
  // scheduler's grant register or the sequencer's stage 1; write: a complete data head
  // slot not in the AW grant register) and the output low.
  logic [NUM_CH-1:0] want_rd;
  logic [NUM_CH-1:0] held_d;
  logic [NUM_CH-1:0] held_q;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      want_rd[c] = seq_sched_pending[c] && !seq_sched_busy[c]
          && !(sched_seq_grant.valid && (sched_seq_grant.chan == CH_W'(c)));
      held_d[c] = regs_rate_cfg[c].en
          && (s2mm[c] ? (wr_rate_ev.want[c] && !wr_ok_q[c]) : (want_rd[c] && !sched_ok_q[c]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  assign rate_regs_ev.rd_valid = pay_rd_valid_q;
  assign rate_regs_ev.rd_chan  = pay_rd_chan_q;
  assign rate_regs_ev.rd_bytes = pay_rd_bytes_q;
  assign rate_regs_ev.wr_valid = pay_wr_valid_q;
  assign rate_regs_ev.wr_chan  = pay_wr_chan_q;
  assign rate_regs_ev.wr_bytes = pay_wr_bytes_q;
  assign rate_regs_ev.held     = held_q;

endmodule
