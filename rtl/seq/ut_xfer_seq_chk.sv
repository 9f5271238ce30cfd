// ut_xfer_seq_chk: assertions of the transfer sequencer, bound to ut_xfer_seq.
// Acceptance only for a ready channel (accept, completion room, and a free read context for
// MM2S or a free write context for S2MM; never MM2MM), an S2MM descriptor loads the write
// context unless it has an early code and never the read context nor the read side's
// pending, one completion entry per acceptance in the next cycle, no command without the
// grant of its
// channel in the previous cycle (the grant the scheduler registered two cycles before the
// command), no burst across 4 KB, bytes within the burst limit and above 0 except null
// bursts, beats within the limit, FIXED only for keyhole descriptors and at a word
// address, the pending bypass, stage-1 status one-hot. The burst limit and the keyhole
// flag of each channel are tracked here from the ports.
module ut_xfer_seq_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    // Only dir of the channel configuration is read.
    // verilator lint_off UNUSEDSIGNAL
    input chan_cfg_t [NUM_CH-1:0] regs_all_cfg,
    // Only the read burst limit of the global configuration is read (the write one is
    // checked in ut_seq_wr_agen_chk).
    input glb_cfg_t               regs_all_glb,
    // Only accept of the commands is read.
    input chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
    // Only chan, src_keyhole, eop, bytes and err of the descriptor are read.
    input desc_t                  fetch_seq_desc,
    // Only chan, bytes and early_err of the completion entry are read.
    input cpl_xfer_t              seq_cpl_xfer,
    // The AXI attributes and the latency flag of the command are not checked here.
    input rd_cmd_t                seq_rd_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic                   fetch_seq_valid,
    input logic      [NUM_CH-1:0] seq_fetch_ready,
    input logic      [NUM_CH-1:0] cpl_seq_room,
    input logic                   seq_cpl_xfer_valid,
    input grant_t                 sched_seq_grant,
    input logic      [NUM_CH-1:0] seq_sched_pending,
    input logic      [NUM_CH-1:0] seq_sched_busy,
    input logic                   seq_rd_valid,
    // design internals
    input logic      [NUM_CH-1:0] agen_acc_ctx_valid,
    input logic      [NUM_CH-1:0] wagen_acc_ctx_free,
    input logic      [NUM_CH-1:0] acc_agen_load,
    input logic      [NUM_CH-1:0] acc_wagen_load
);

  localparam int PAGE_BYTES = 4096;
  localparam int BEATS_LOG2 = $clog2(BURST_BEATS);

  // ---------------------------------------------------------------- reference values
  logic                   acc;
  logic [BURST_LOG_W-1:0] glb_log2_q1;
  logic [BURST_LOG_W-1:0] glb_log2_q2;  // limit setting the command was computed with
  int                     lim_beats;
  int                     cmd_beats;
  int                     cmd_lane;
  logic [     NUM_CH-1:0] keyhole_q;  // keyhole flag of the channel's descriptor

  assign acc = fetch_seq_valid && seq_fetch_ready[fetch_seq_desc.chan];

  function automatic logic acc_take_c(logic [CH_W-1:0] c);
    return acc && (fetch_seq_desc.chan == c);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_log2_q1 <= '0;
      glb_log2_q2 <= '0;
      keyhole_q   <= '0;
    end else begin
      glb_log2_q1 <= regs_all_glb.max_rd_burst_log2;
      glb_log2_q2 <= glb_log2_q1;
      if (acc && regs_all_cfg[fetch_seq_desc.chan].dir == DIR_MM2S) begin
        keyhole_q[fetch_seq_desc.chan] <= fetch_seq_desc.src_keyhole;
      end
    end
  end

  always_comb begin
    lim_beats = 1 << ((int'(glb_log2_q2) < BEATS_LOG2) ? int'(glb_log2_q2) : BEATS_LOG2);
    cmd_lane  = seq_rd_cmd.fixed ? 0 : int'(seq_rd_cmd.addr[LANE_W-1:0]);
    cmd_beats = (cmd_lane + int'(seq_rd_cmd.bytes) + DATA_BYTES - 1) >> LANE_W;
  end

  // ---------------------------------------------------------------- acceptance
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    a_ready_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_fetch_ready[c] |-> ctl_all_cmd[c].accept && cpl_seq_room[c]
                             && ((regs_all_cfg[c].dir == DIR_MM2S && !agen_acc_ctx_valid[c])
                              || (regs_all_cfg[c].dir == DIR_S2MM && wagen_acc_ctx_free[c])))
    else $error("ut_xfer_seq: channel %0d ready without a free context and room", c);

    a_ready_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctl_all_cmd[c].accept && cpl_seq_room[c]
      && ((regs_all_cfg[c].dir == DIR_MM2S && !agen_acc_ctx_valid[c])
       || (regs_all_cfg[c].dir == DIR_S2MM && wagen_acc_ctx_free[c])) |-> seq_fetch_ready[c])
    else $error("ut_xfer_seq: channel %0d not ready with a free context and room", c);

    a_load_s2mm :
    assert property (@(posedge clk) disable iff (!rst_n) acc_take_c(
        CH_W'(c)
    ) && regs_all_cfg[c].dir == DIR_S2MM |-> !acc_agen_load[c] &&
        (acc_wagen_load[c] == (fetch_seq_desc.err == ERR_OK)))
    else $error("ut_xfer_seq: channel %0d S2MM descriptor loaded the wrong context", c);

    a_load_mm2s :
    assert property (@(posedge clk) disable iff (!rst_n) acc_take_c(
        CH_W'(c)
    ) && regs_all_cfg[c].dir == DIR_MM2S &&
        fetch_seq_desc.err == ERR_OK |-> acc_agen_load[c] && !acc_wagen_load[c])
    else $error("ut_xfer_seq: channel %0d MM2S descriptor loaded the wrong context", c);

    a_rd_load_taken :
    assert property (@(posedge clk) disable iff (!rst_n) acc_agen_load[c] |-> acc_take_c(
        CH_W'(c)
    ) && regs_all_cfg[c].dir == DIR_MM2S)
    else $error("ut_xfer_seq: channel %0d read context loaded without an MM2S acceptance", c);

    a_wr_load_taken :
    assert property (@(posedge clk) disable iff (!rst_n) acc_wagen_load[c] |-> acc_take_c(
        CH_W'(c)
    ) && regs_all_cfg[c].dir == DIR_S2MM && fetch_seq_desc.err == ERR_OK)
    else $error("ut_xfer_seq: channel %0d write context loaded without an S2MM acceptance", c);

    a_pending_read_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_sched_pending[c] |-> agen_acc_ctx_valid[c] || acc_agen_load[c])
    else $error("ut_xfer_seq: channel %0d pending without read work", c);
  end

  a_xfer_per_acc :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cpl_xfer_valid == $past(acc))
  else $error("ut_xfer_seq: completion entry without an acceptance, or missing");

  a_xfer_chan :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cpl_xfer_valid |-> seq_cpl_xfer.chan == $past(
      fetch_seq_desc.chan
  ) && seq_cpl_xfer.early_err == $past(
      fetch_seq_desc.err
  ))
  else $error("ut_xfer_seq: completion entry does not match the accepted descriptor");

  a_xfer_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cpl_xfer_valid |-> seq_cpl_xfer.bytes
                           == ((seq_cpl_xfer.early_err == ERR_OK) ? $past(
      fetch_seq_desc.bytes
  ) : '0))
  else $error("ut_xfer_seq: completion entry bytes wrong");

  a_pending_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc && fetch_seq_desc.err == ERR_OK && regs_all_cfg[fetch_seq_desc.chan].dir == DIR_MM2S
    |-> seq_sched_pending[fetch_seq_desc.chan])
  else $error("ut_xfer_seq: accepted descriptor not pending in its acceptance cycle");

  a_busy_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_sched_busy))
  else $error("ut_xfer_seq: stage 1 holds more than one channel");

  // ---------------------------------------------------------------- commands
  a_cmd_granted :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rd_valid |-> $past(
      sched_seq_grant.valid
  ) && $past(
      sched_seq_grant.chan
  ) == seq_rd_cmd.chan)
  else $error("ut_xfer_seq: command without a grant of its channel");

  a_cmd_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rd_valid |-> seq_sched_busy[seq_rd_cmd.chan])
  else $error("ut_xfer_seq: command while stage 1 is not marked busy");

  a_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rd_valid && !seq_rd_cmd.fixed
    |-> int'(seq_rd_cmd.addr[11:0]) + int'(seq_rd_cmd.bytes) <= PAGE_BYTES)
  else $error("ut_xfer_seq: burst crosses a 4 KB boundary");

  a_bytes_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rd_valid |-> int'(seq_rd_cmd.bytes) <= lim_beats * DATA_BYTES)
  else $error("ut_xfer_seq: burst longer than the burst limit");

  a_beats_limit :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rd_valid |-> cmd_beats <= lim_beats)
  else $error("ut_xfer_seq: burst has more beats than the burst limit");

  a_bytes_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rd_valid && seq_rd_cmd.bytes == '0
    |-> seq_rd_cmd.pkt_last && !seq_rd_cmd.desc_last && !seq_rd_cmd.pkt_first
        && !seq_rd_cmd.fixed)
  else $error("ut_xfer_seq: empty burst that is not a null burst");

  a_fixed_keyhole :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rd_valid && seq_rd_cmd.bytes != '0 |-> seq_rd_cmd.fixed == keyhole_q[seq_rd_cmd.chan])
  else $error("ut_xfer_seq: FIXED burst of a non-keyhole descriptor, or the reverse");

  a_fixed_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rd_valid && seq_rd_cmd.fixed |-> seq_rd_cmd.addr[LANE_W-1:0] == '0)
  else $error("ut_xfer_seq: FIXED burst not at a word address");

endmodule

bind ut_xfer_seq ut_xfer_seq_chk u_xfer_seq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_all_cfg      (regs_all_cfg),
    .regs_all_glb      (regs_all_glb),
    .ctl_all_cmd       (ctl_all_cmd),
    .fetch_seq_desc    (fetch_seq_desc),
    .fetch_seq_valid   (fetch_seq_valid),
    .seq_fetch_ready   (seq_fetch_ready),
    .cpl_seq_room      (cpl_seq_room),
    .seq_cpl_xfer_valid(seq_cpl_xfer_valid),
    .seq_cpl_xfer      (seq_cpl_xfer),
    .sched_seq_grant   (sched_seq_grant),
    .seq_sched_pending (seq_sched_pending),
    .seq_sched_busy    (seq_sched_busy),
    .seq_rd_valid      (seq_rd_valid),
    .seq_rd_cmd        (seq_rd_cmd),
    .agen_acc_ctx_valid(agen_acc_ctx_valid),
    .wagen_acc_ctx_free(wagen_acc_ctx_free),
    .acc_agen_load     (acc_agen_load),
    .acc_wagen_load    (acc_wagen_load)
);
