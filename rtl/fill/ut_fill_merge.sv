// ut_fill_merge: joins the copy packer's packed stream and the fill generator's in front
// of one copy writer input, at descriptor boundaries. LANE names the copy lane (checked
// only; the sources are the lane's). A select register (packer or generator) and an
// open-descriptor flag with its channel; the select changes only while no descriptor is
// open (after a taken last beat, or when the open descriptor's channel drains). At a
// boundary it turns to the other source when that source may pass and the current one
// has just ended a descriptor or may not pass. A packer beat that opens a descriptor of
// c may pass only while seq_wr_plan_valid[c] is high and seq_fill_head[c] low (the
// ordering rule of fills and copies of one channel); once offered it stays offered until
// taken (the head may change meanwhile: a late pop). No latency: cp_wr_beat is a
// multiplexer on the sources' flops by the select register, so the writer's ready keeps
// its dependence on flops and the beat's channel only. Handshakes: valid/ready on each
// side; a source's ready never depends on its valid.
module ut_fill_merge
  import ut_cfg_pkg::*;
  import ut_pkg::*;
#(
    parameter int LANE = FILL_LANE_ALL
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Only drain of the commands is read.
    // verilator lint_off UNUSEDSIGNAL
    input  chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
    // verilator lint_on UNUSEDSIGNAL
    // plan-queue heads of the sequencer
    input  logic      [NUM_CH-1:0] seq_wr_plan_valid,
    input  logic      [NUM_CH-1:0] seq_fill_head,
    // copy packer
    input  logic                   cp_mrg_valid,
    input  pkt_beat_t              cp_mrg_beat,
    output logic                   mrg_cp_ready,
    // fill generator
    input  logic                   fill_mrg_valid,
    input  pkt_beat_t              fill_mrg_beat,
    output logic                   mrg_fill_ready,
    // copy writer
    output logic                   cp_wr_valid,
    output pkt_beat_t              cp_wr_beat,
    input  logic                   wr_cp_ready
);

  if (LANE != FILL_LANE_BULK && LANE != FILL_LANE_LAT && LANE != FILL_LANE_ALL) begin : g_chk_lane
    $fatal(1, "ut_fill_merge: LANE must be FILL_LANE_BULK, FILL_LANE_LAT or FILL_LANE_ALL");
  end

  logic            sel_fill_q;  // the generator is selected
  logic            open_q;  // a descriptor is open (its first beat taken, its last not)
  logic [CH_W-1:0] open_chan_q;
  logic            cp_hold_q;  // a packer beat was offered and not taken in the last cycle
  logic [CH_W-1:0] cp_hold_chan_q;

  // A packer beat may pass inside the open descriptor, or open one under the plan rule, or
  // is the beat offered in the last cycle and not taken. The plan rule was met when it was
  // first offered; the head it saw can still change before the beat is taken (the pop of
  // the channel's previous plan may come a cycle after that descriptor's last beat, and
  // the next plan may not be computed yet), but an offer is not withdrawn, and the rule's
  // proof holds from the first offer (the sequencer's page, fill descriptors).
  logic            cp_gate;
  logic            cp_held;
  logic            cp_ok;
  logic            cp_pass;
  logic            hs;
  logic            hs_last;
  logic            open_d;

  always_comb begin
    cp_gate = seq_wr_plan_valid[cp_mrg_beat.chan] && !seq_fill_head[cp_mrg_beat.chan];
    cp_held = cp_hold_q && (cp_hold_chan_q == cp_mrg_beat.chan);
    cp_ok   = open_q || cp_gate || cp_held;
    cp_pass = cp_mrg_valid && cp_ok;
  end

  assign cp_wr_beat     = sel_fill_q ? fill_mrg_beat : cp_mrg_beat;
  assign cp_wr_valid    = sel_fill_q ? fill_mrg_valid : cp_pass;
  assign mrg_cp_ready   = !sel_fill_q && wr_cp_ready && cp_ok;
  assign mrg_fill_ready = sel_fill_q && wr_cp_ready;
  assign hs             = cp_wr_valid && wr_cp_ready;
  assign hs_last        = hs && cp_wr_beat.last;

  // The open descriptor's channel draining: its source drops its beats, so the boundary
  // is taken at once.
  always_comb begin
    if (hs) begin
      open_d = !cp_wr_beat.last;
    end else if (open_q && ctl_all_cmd[open_chan_q].drain) begin
      open_d = 1'b0;
    end else begin
      open_d = open_q;
    end
  end

  // The packer's gate at a boundary (no descriptor open), for the turn decision.
  logic cp_may;
  logic sel_d;

  always_comb begin
    cp_may = cp_mrg_valid && cp_gate;
    sel_d  = sel_fill_q;
    if (!open_d) begin
      if (!sel_fill_q) begin
        sel_d = fill_mrg_valid && (hs_last || !cp_pass);
      end else begin
        sel_d = !(cp_may && (hs_last || !fill_mrg_valid));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_fill_q     <= 1'b0;
      open_q         <= 1'b0;
      open_chan_q    <= '0;
      cp_hold_q      <= 1'b0;
      cp_hold_chan_q <= '0;
    end else begin
      sel_fill_q <= sel_d;
      open_q     <= open_d;
      if (hs) open_chan_q <= cp_wr_beat.chan;
      // a packer beat offered to the writer and not taken (the select keeps the packer then)
      cp_hold_q      <= !sel_fill_q && cp_pass && !wr_cp_ready;
      cp_hold_chan_q <= cp_mrg_beat.chan;
    end
  end

endmodule
