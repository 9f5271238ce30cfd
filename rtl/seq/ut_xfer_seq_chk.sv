// ut_xfer_seq_chk: assertions of the transfer sequencer, bound to ut_xfer_seq.
// Acceptance exactly for a ready channel (accept, completion room, and the contexts of its
// direction: read free for MM2S, the write context itself free for S2MM, for MM2MM read
// free and the write context or the write side's next entry able to take it, a rule never
// stricter than the S2MM one); the contexts each
// direction loads (S2MM the write context only, MM2MM both, none with an early code except
// the null burst of MM2S); one completion entry per acceptance in the next cycle; no
// command without the grant of its channel in the previous cycle; no burst across 4 KB;
// bytes within the burst limit and above 0 except null bursts; beats within the limit;
// FIXED only for keyhole descriptors and at a word address; the pending bypass; stage-1
// status one-hot; copy bursts exactly for MM2MM channels, never null, each descriptor its
// own packet (pkt_first on its first burst, pkt_last exactly with desc_last). Fill
// descriptors: the write context only, a fill command the cycle after, ready of an MM2MM
// channel only with the fill generator's room. The burst limit, the keyhole flag and the
// open copy descriptor of each channel are tracked here.
module ut_xfer_seq_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    // Only dir of the channel configuration is read.
    // verilator lint_off UNUSEDSIGNAL
    input chan_cfg_t  [NUM_CH-1:0] regs_all_cfg,
    // Only the read burst limit of the global configuration is read (the write one is
    // checked in ut_seq_wr_agen_chk).
    input glb_cfg_t                regs_all_glb,
    // Only accept and drain of the commands are read.
    input chan_cmd_t  [NUM_CH-1:0] ctl_all_cmd,
    // Only chan, src_keyhole, eop, bytes, the fill fields and err of the descriptor are read.
    input desc_t                   fetch_seq_desc,
    // Only chan, bytes and early_err of the completion entry are read.
    input cpl_xfer_t               seq_cpl_xfer,
    // The AXI attributes, the address and the latency flag are not all checked here.
    input rd_cmd_t                 seq_rd_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    fetch_seq_valid,
    input logic       [NUM_CH-1:0] seq_fetch_ready,
    input logic       [NUM_CH-1:0] cpl_seq_room,
    input logic                    seq_cpl_xfer_valid,
    // The one-hot channel copy of the grant is checked in the scheduler's checker.
    // verilator lint_off UNUSEDSIGNAL
    input seq_grant_t              sched_seq_grant,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [NUM_CH-1:0] seq_sched_pending,
    input logic       [NUM_CH-1:0] seq_sched_busy,
    input logic                    seq_rd_valid,
    // design internals
    input logic       [NUM_CH-1:0] agen_acc_ctx_valid,
    input logic       [NUM_CH-1:0] wagen_acc_ctx_free,
    input logic       [NUM_CH-1:0] wagen_acc_copy_free,
    input logic       [NUM_CH-1:0] acc_agen_load,
    input logic       [NUM_CH-1:0] acc_wagen_load,
    // fill path
    input logic       [NUM_CH-1:0] fill_seq_room,
    input logic                    seq_fill_valid,
    input fill_cmd_t               seq_fill_cmd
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
  logic [     NUM_CH-1:0] cp_open_q;  // a copy burst of the channel's descriptor was issued
  logic [     NUM_CH-1:0] dir_rd;  // the direction reads memory (MM2S, MM2MM)
  logic [     NUM_CH-1:0] dir_ok;  // the contexts of the channel's direction are free

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      dir_rd[c] = (regs_all_cfg[c].dir == DIR_MM2S) || (regs_all_cfg[c].dir == DIR_MM2MM);
      dir_ok[c] = ((regs_all_cfg[c].dir == DIR_MM2S) && !agen_acc_ctx_valid[c])
               || ((regs_all_cfg[c].dir == DIR_S2MM) && wagen_acc_ctx_free[c])
               || ((regs_all_cfg[c].dir == DIR_MM2MM) && !agen_acc_ctx_valid[c]
                   && wagen_acc_copy_free[c] && fill_seq_room[c]);
    end
  end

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
      if (acc && dir_rd[fetch_seq_desc.chan]) begin
        keyhole_q[fetch_seq_desc.chan] <= fetch_seq_desc.src_keyhole;
      end
    end
  end

  // The design clears its packet-open flag on a drain before the command of that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_open_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (ctl_all_cmd[c].drain || ctl_all_cmd[c].ring_reset) begin
          cp_open_q[c] <= 1'b0;
        end else if (seq_rd_valid && seq_rd_cmd.copy && seq_rd_cmd.chan == CH_W'(c)) begin
          cp_open_q[c] <= !seq_rd_cmd.desc_last;
        end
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
      seq_fetch_ready[c] |-> ctl_all_cmd[c].accept && cpl_seq_room[c] && dir_ok[c])
    else $error("ut_xfer_seq: channel %0d ready without a free context and room", c);

    a_ready_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctl_all_cmd[c].accept && cpl_seq_room[c] && dir_ok[c] |-> seq_fetch_ready[c])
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

    // An MM2MM descriptor loads both contexts (a fill only the write one), or neither with
    // an early code.
    a_load_mm2mm :
    assert property (@(posedge clk) disable iff (!rst_n) acc_take_c(
        CH_W'(c)
    ) && regs_all_cfg[c].dir == DIR_MM2MM |->
        (acc_agen_load[c] == (fetch_seq_desc.err == ERR_OK && !fetch_seq_desc.fill)) &&
        (acc_wagen_load[c] == (fetch_seq_desc.err == ERR_OK)))
    else $error("ut_xfer_seq: channel %0d MM2MM descriptor loaded the wrong contexts", c);

    // The fetcher gives a fill on another direction DESC_FORMAT.
    a_fill_mm2mm :
    assert property (@(posedge clk) disable iff (!rst_n) acc_take_c(
        CH_W'(c)
    ) && fetch_seq_desc.fill && fetch_seq_desc.err == ERR_OK |-> regs_all_cfg[c].dir == DIR_MM2MM)
    else $error("ut_xfer_seq: channel %0d fill without an early code on a non-MM2MM channel", c);

    a_rd_load_taken :
    assert property (@(posedge clk) disable iff (!rst_n) acc_agen_load[c] |-> acc_take_c(
        CH_W'(c)
    ) && dir_rd[c])
    else $error("ut_xfer_seq: channel %0d read context loaded without a read acceptance", c);

    a_wr_load_taken :
    assert property (@(posedge clk) disable iff (!rst_n) acc_wagen_load[c] |-> acc_take_c(
        CH_W'(c)
    ) && (regs_all_cfg[c].dir == DIR_S2MM || regs_all_cfg[c].dir == DIR_MM2MM) &&
        fetch_seq_desc.err == ERR_OK)
    else $error("ut_xfer_seq: channel %0d write context loaded without a write acceptance", c);

    // The S2MM rule (the context itself) is the stricter one: whatever may load the write
    // context directly may also be taken by an MM2MM acceptance.
    a_ctx_free_copy_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      wagen_acc_ctx_free[c] |-> wagen_acc_copy_free[c])
    else $error("ut_xfer_seq: channel %0d write context free but the write side refuses", c);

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
    acc && fetch_seq_desc.err == ERR_OK && dir_rd[fetch_seq_desc.chan] && !fetch_seq_desc.fill
    |-> seq_sched_pending[fetch_seq_desc.chan])
  else $error("ut_xfer_seq: accepted descriptor not pending in its acceptance cycle");

  // ---------------------------------------------------------------- fill commands
  logic acc_fill;

  assign acc_fill = acc && fetch_seq_desc.fill && fetch_seq_desc.err == ERR_OK;

  a_fill_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fill_valid == $past(acc_fill))
  else $error("ut_xfer_seq: fill command without an accepted fill, or missing");

  a_fill_cmd_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_fill_valid |-> seq_fill_cmd.chan == $past(
      fetch_seq_desc.chan
  ) && seq_fill_cmd.bytes == $past(
      fetch_seq_desc.bytes
  ) && seq_fill_cmd.mode == $past(
      fetch_seq_desc.fill_mode
  ) && seq_fill_cmd.pattern == $past(
      fetch_seq_desc.fill_pattern
  ) && seq_fill_cmd.mode != FILL_RSVD && seq_fill_cmd.bytes != '0)
  else $error("ut_xfer_seq: fill command does not match the accepted fill");

  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_fill |-> fill_seq_room[fetch_seq_desc.chan])
  else $error("ut_xfer_seq: fill accepted without the generator's room");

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

  // ---------------------------------------------------------------- copy bursts
  // The direction is a shadow, constant while the channel has work.
  a_copy_dir :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rd_valid |-> seq_rd_cmd.copy == (regs_all_cfg[seq_rd_cmd.chan].dir == DIR_MM2MM))
  else $error("ut_xfer_seq: copy flag of a burst differs from the channel's direction");

  a_copy_no_null :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rd_valid && seq_rd_cmd.copy |-> seq_rd_cmd.bytes != '0)
  else $error("ut_xfer_seq: null burst of a copy channel");

  a_copy_pkt_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rd_valid && seq_rd_cmd.copy |-> seq_rd_cmd.pkt_last == seq_rd_cmd.desc_last)
  else $error("ut_xfer_seq: copy burst with pkt_last not equal to desc_last");

  a_copy_pkt_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rd_valid && seq_rd_cmd.copy |-> seq_rd_cmd.pkt_first == !cp_open_q[seq_rd_cmd.chan])
  else $error("ut_xfer_seq: pkt_first of a copy burst not on its descriptor's first burst");

endmodule

bind ut_xfer_seq ut_xfer_seq_chk u_xfer_seq_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_all_cfg       (regs_all_cfg),
    .regs_all_glb       (regs_all_glb),
    .ctl_all_cmd        (ctl_all_cmd),
    .fetch_seq_desc     (fetch_seq_desc),
    .fetch_seq_valid    (fetch_seq_valid),
    .seq_fetch_ready    (seq_fetch_ready),
    .cpl_seq_room       (cpl_seq_room),
    .seq_cpl_xfer_valid (seq_cpl_xfer_valid),
    .seq_cpl_xfer       (seq_cpl_xfer),
    .sched_seq_grant    (sched_seq_grant),
    .seq_sched_pending  (seq_sched_pending),
    .seq_sched_busy     (seq_sched_busy),
    .seq_rd_valid       (seq_rd_valid),
    .seq_rd_cmd         (seq_rd_cmd),
    .agen_acc_ctx_valid (agen_acc_ctx_valid),
    .wagen_acc_ctx_free (wagen_acc_ctx_free),
    .wagen_acc_copy_free(wagen_acc_copy_free),
    .acc_agen_load      (acc_agen_load),
    .acc_wagen_load     (acc_wagen_load),
    .fill_seq_room      (fill_seq_room),
    .seq_fill_valid     (seq_fill_valid),
    .seq_fill_cmd       (seq_fill_cmd)
);
