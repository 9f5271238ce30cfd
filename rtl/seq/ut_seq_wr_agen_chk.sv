// ut_seq_wr_agen_chk: assertions of the write-side address generator, bound to
// ut_seq_wr_agen. Shown plans: bytes 1..BURST_BYTES, no INCR plan across 4 KB, FIXED at a
// word address, the queue's own channel; pops only of a shown plan and never with a cut;
// queues thermometer-coded and never pushed when full (at most WPLAN_DEPTH plans); loads
// only into a free context, one per cycle. Each plan entering a queue is checked against a
// walk of the descriptor kept here from the load (row and plane bases from the strides,
// contiguous addresses inside a row, bytes within the row and the burst limit configured
// two cycles earlier, FIXED exactly for keyhole descriptors, the descriptor's tag,
// desc_last exactly on the plan that completes X_LEN x Y_COUNT x Z_COUNT bytes, a new load
// only once the previous descriptor ended, was cut or drained). After a cut no plan of
// that tag is shown or queued until a new descriptor with that tag loads; after a drain no
// plan is shown.
module ut_seq_wr_agen_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic    [BURST_LOG_W-1:0]                  regs_agen_burst_log2,
    input logic    [     NUM_CH-1:0]                  ctl_agen_drain,
    input logic    [     NUM_CH-1:0]                  ctl_agen_ring_reset,
    input logic    [     NUM_CH-1:0]                  acc_agen_load,
    // Only the destination and size fields of the descriptor are read.
    // verilator lint_off UNUSEDSIGNAL
    input desc_t                                      acc_agen_load_desc,
    // The attributes of the plans are not checked here.
    input wr_cmd_t [     NUM_CH-1:0]                  seq_wr_plan,
    // verilator lint_on UNUSEDSIGNAL
    input logic    [     NUM_CH-1:0]                  agen_acc_ctx_free,
    input logic    [     NUM_CH-1:0]                  seq_wr_plan_valid,
    input logic    [     NUM_CH-1:0]                  seq_wr_desc,
    input logic    [     NUM_CH-1:0]                  wr_seq_plan_pop,
    input logic    [     NUM_CH-1:0]                  wr_seq_cut,
    input logic    [     NUM_CH-1:0]                  wr_seq_cut_tag,
    // design internals: queue valid bits and the plan of stage 2
    input logic    [     NUM_CH-1:0][WPLAN_DEPTH-1:0] q_valid_q,
    input logic    [     NUM_CH-1:0]                  s2_push,
    input logic    [       CH_W-1:0]                  s2_chan,
    input logic    [     ADDR_W-1:0]                  s2_addr,
    input logic    [   BBYTES_W-1:0]                  s2_bytes,
    input logic                                       s2_fixed,
    input logic                                       s2_desc_last,
    input logic                                       s2_tag
);

  localparam int PAGE_BYTES = 4096;
  localparam int BEATS_LOG2 = $clog2(BURST_BEATS);
  localparam int QD = WPLAN_DEPTH;
  localparam longint unsigned ADDR_MASK = (ADDR_W >= 64) ? '1 : ((64'd1 << ADDR_W) - 1);
  localparam longint unsigned WORD_MASK_L = ~(longint'(DATA_BYTES) - 64'd1);

  // ---------------------------------------------------------------- burst limit
  logic [BURST_LOG_W-1:0] log2_q1;
  logic [BURST_LOG_W-1:0] log2_q2;  // limit setting a plan in stage 2 was computed with
  int                     lim_beats;
  int                     s2_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log2_q1 <= '0;
      log2_q2 <= '0;
    end else begin
      log2_q1 <= regs_agen_burst_log2;
      log2_q2 <= log2_q1;
    end
  end

  always_comb begin
    lim_beats = 1 << ((int'(log2_q2) < BEATS_LOG2) ? int'(log2_q2) : BEATS_LOG2);
    s2_beats  = ((s2_fixed ? 0 : int'(s2_addr[LANE_W-1:0])) + int'(s2_bytes) + DATA_BYTES - 1)
              >> LANE_W;
  end

  a_load_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(acc_agen_load))
  else $error("ut_seq_wr_agen: more than one context load in a cycle");

  // ---------------------------------------------------------------- reference walk
  // Per channel: the descriptor in the context as the checker saw it loaded, and where the
  // next plan must start.
  logic [NUM_CH-1:0] active_q;  // a descriptor is loaded and not ended
  logic [NUM_CH-1:0] tag_q;  // its tag (flips at each load; 0 first)
  logic [NUM_CH-1:0] keyhole_q;
  logic [NUM_CH-1:0][1:0] blocked_q;  // a cut named this tag since its load
  longint unsigned dst_q[NUM_CH];
  longint ys_q[NUM_CH];
  longint zs_q[NUM_CH];
  longint unsigned xlen_q[NUM_CH];
  longint unsigned ycnt_q[NUM_CH];
  longint unsigned total_q[NUM_CH];
  longint unsigned sum_q[NUM_CH];  // bytes planned so far
  longint unsigned row_left_q[NUM_CH];  // bytes left in the row
  longint unsigned row_q[NUM_CH];  // row index in the plane
  longint unsigned plane_q[NUM_CH];
  longint unsigned next_q[NUM_CH];  // address of the next plan

  function automatic longint unsigned row_addr(longint unsigned dst, longint ys, longint zs,
                                               longint unsigned r, longint unsigned p);
    return (dst + longint'(r) * ys + longint'(p) * zs) & ADDR_MASK;
  endfunction

  for (genvar c = 0; c < NUM_CH; c++) begin : g_walk
    logic cut_cur;  // the cut names the checker's current descriptor
    logic push_c;  // a plan of c enters its queue
    logic row_end;  // it ends its row

    assign cut_cur = wr_seq_cut[c] && (wr_seq_cut_tag[c] == tag_q[c]);
    assign push_c  = s2_push[c];
    assign row_end = (longint'(s2_bytes) == row_left_q[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[c]  <= 1'b0;
        tag_q[c]     <= 1'b1;
        keyhole_q[c] <= 1'b0;
        blocked_q[c] <= '0;
      end else begin
        if (wr_seq_cut[c]) blocked_q[c][wr_seq_cut_tag[c]] <= 1'b1;
        if (ctl_agen_ring_reset[c]) begin
          tag_q[c]     <= 1'b1;
          blocked_q[c] <= '0;
        end
        if (ctl_agen_drain[c]) begin
          active_q[c] <= 1'b0;
        end else if (acc_agen_load[c]) begin
          active_q[c]             <= 1'b1;
          tag_q[c]                <= ctl_agen_ring_reset[c] || !tag_q[c];
          keyhole_q[c]            <= acc_agen_load_desc.dst_keyhole;
          blocked_q[c][!tag_q[c]] <= 1'b0;
        end else if (cut_cur) begin
          active_q[c] <= 1'b0;
        end else if (push_c && s2_desc_last) begin
          active_q[c] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (acc_agen_load[c]) begin
        dst_q[c] <= longint'(acc_agen_load_desc.dst_addr);
        ys_q[c] <= longint'($signed(acc_agen_load_desc.dst_y_stride));
        zs_q[c] <= longint'($signed(acc_agen_load_desc.dst_z_stride));
        xlen_q[c] <= longint'(acc_agen_load_desc.x_len);
        ycnt_q[c] <= longint'(acc_agen_load_desc.y_count);
        total_q[c] <= longint'(acc_agen_load_desc.x_len) * longint'(acc_agen_load_desc.y_count)
                    * longint'(acc_agen_load_desc.z_count);
        sum_q[c] <= 0;
        row_q[c] <= 0;
        plane_q[c] <= 0;
        if (acc_agen_load_desc.dst_keyhole) begin
          row_left_q[c] <= longint'(acc_agen_load_desc.x_len)
                         * longint'(acc_agen_load_desc.y_count)
                         * longint'(acc_agen_load_desc.z_count);
          next_q[c] <= longint'(acc_agen_load_desc.dst_addr) & WORD_MASK_L;
        end else begin
          row_left_q[c] <= longint'(acc_agen_load_desc.x_len);
          next_q[c]     <= longint'(acc_agen_load_desc.dst_addr);
        end
      end else if (push_c) begin
        sum_q[c] <= sum_q[c] + longint'(s2_bytes);
        if (keyhole_q[c]) begin
          row_left_q[c] <= row_left_q[c] - longint'(s2_bytes);
        end else if (!row_end) begin
          row_left_q[c] <= row_left_q[c] - longint'(s2_bytes);
          next_q[c]     <= (next_q[c] + longint'(s2_bytes)) & ADDR_MASK;
        end else if (row_q[c] + 1 < ycnt_q[c]) begin
          row_left_q[c] <= xlen_q[c];
          row_q[c]      <= row_q[c] + 1;
          next_q[c]     <= row_addr(dst_q[c], ys_q[c], zs_q[c], row_q[c] + 1, plane_q[c]);
        end else begin
          row_left_q[c] <= xlen_q[c];
          row_q[c]      <= 0;
          plane_q[c]    <= plane_q[c] + 1;
          next_q[c]     <= row_addr(dst_q[c], ys_q[c], zs_q[c], 0, plane_q[c] + 1);
        end
      end
    end

    // ---------------------------------------------------------------- queue and head
    a_pop_shown :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_seq_plan_pop[c] |-> seq_wr_plan_valid[c])
    else $error("ut_seq_wr_agen: channel %0d popped without a plan shown", c);

    a_no_pop_at_cut :
    assert property (@(posedge clk) disable iff (!rst_n) wr_seq_cut[c] |-> !wr_seq_plan_pop[c])
    else $error("ut_seq_wr_agen: channel %0d popped in the cycle of its cut", c);

    a_queue_thermo :
    assert property (@(posedge clk) disable iff (!rst_n)
      (q_valid_q[c] & (q_valid_q[c] + QD'(1))) == '0)
    else $error("ut_seq_wr_agen: channel %0d plan queue entries not in order", c);

    a_push_room :
    assert property (@(posedge clk) disable iff (!rst_n) push_c |-> !q_valid_q[c][QD-1])
    else $error("ut_seq_wr_agen: channel %0d plan pushed into a full queue", c);

    a_head_chan :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_wr_plan_valid[c] |-> seq_wr_plan[c].chan == CH_W'(c))
    else $error("ut_seq_wr_agen: channel %0d shows a plan of another channel", c);

    a_head_bytes :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_wr_plan_valid[c] |-> (seq_wr_plan[c].bytes != '0)
                               && (int'(seq_wr_plan[c].bytes) <= BURST_BYTES))
    else $error("ut_seq_wr_agen: channel %0d plan with 0 or too many bytes", c);

    a_head_4k :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_wr_plan_valid[c] && !seq_wr_plan[c].fixed
      |-> int'(seq_wr_plan[c].addr[11:0]) + int'(seq_wr_plan[c].bytes) <= PAGE_BYTES)
    else $error("ut_seq_wr_agen: channel %0d INCR plan crosses a 4 KB boundary", c);

    a_head_fixed_word :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_wr_plan_valid[c] && seq_wr_plan[c].fixed |-> seq_wr_plan[c].addr[LANE_W-1:0] == '0)
    else $error("ut_seq_wr_agen: channel %0d FIXED plan not at a word address", c);

    a_head_not_cut :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_wr_plan_valid[c] |-> !blocked_q[c][seq_wr_plan[c].tag])
    else $error("ut_seq_wr_agen: channel %0d shows a plan of a cut descriptor", c);

    a_drain_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctl_agen_drain[c] |=> !seq_wr_plan_valid[c] && !seq_wr_desc[c])
    else $error("ut_seq_wr_agen: channel %0d keeps plans after a drain", c);

    a_load_free :
    assert property (@(posedge clk) disable iff (!rst_n) acc_agen_load[c] |-> agen_acc_ctx_free[c])
    else $error("ut_seq_wr_agen: channel %0d loaded while its context is not free", c);

    // A load ends nothing silently: the previous descriptor has ended (desc_last), was cut
    // or drained, or its last plan is in stage 2 now.
    a_load_prev_ended :
    assert property (@(posedge clk) disable iff (!rst_n)
      acc_agen_load[c] && !ctl_agen_drain[c]
      |-> !active_q[c] || cut_cur || (push_c && s2_desc_last))
    else $error("ut_seq_wr_agen: channel %0d loaded before its descriptor ended", c);

    // ---------------------------------------------------------------- plans entering a queue
    a_push_chan :
    assert property (@(posedge clk) disable iff (!rst_n) push_c |-> s2_chan == CH_W'(c))
    else $error("ut_seq_wr_agen: channel %0d pushed a plan of another channel", c);

    a_push_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      push_c |-> active_q[c] && (s2_tag == tag_q[c]) && !blocked_q[c][s2_tag])
    else $error("ut_seq_wr_agen: channel %0d plan without a live descriptor of its tag", c);

    a_push_fixed :
    assert property (@(posedge clk) disable iff (!rst_n) push_c |-> s2_fixed == keyhole_q[c])
    else
      $error(
          "ut_seq_wr_agen: channel %0d FIXED plan of a non-keyhole descriptor, or the reverse", c
      );

    a_push_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      push_c |-> (s2_bytes != '0) && (int'(s2_bytes) <= lim_beats * DATA_BYTES)
                 && (s2_beats <= lim_beats))
    else $error("ut_seq_wr_agen: channel %0d plan beyond the write burst limit", c);

    a_push_in_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      push_c |-> longint'(s2_bytes) <= row_left_q[c])
    else $error("ut_seq_wr_agen: channel %0d plan runs past its row end", c);

    a_push_addr :
    assert property (@(posedge clk) disable iff (!rst_n) push_c |-> longint'(s2_addr) == next_q[c])
    else $error("ut_seq_wr_agen: channel %0d plan address off the destination walk", c);

    a_push_desc_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      push_c |-> s2_desc_last == (sum_q[c] + longint'(s2_bytes) == total_q[c]))
    else $error("ut_seq_wr_agen: channel %0d desc_last not on the plan that ends the bytes", c);
  end

endmodule

bind ut_seq_wr_agen ut_seq_wr_agen_chk u_seq_wr_agen_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_agen_burst_log2(regs_agen_burst_log2),
    .ctl_agen_drain      (ctl_agen_drain),
    .ctl_agen_ring_reset (ctl_agen_ring_reset),
    .acc_agen_load       (acc_agen_load),
    .acc_agen_load_desc  (acc_agen_load_desc),
    .seq_wr_plan         (seq_wr_plan),
    .agen_acc_ctx_free   (agen_acc_ctx_free),
    .seq_wr_plan_valid   (seq_wr_plan_valid),
    .seq_wr_desc         (seq_wr_desc),
    .wr_seq_plan_pop     (wr_seq_plan_pop),
    .wr_seq_cut          (wr_seq_cut),
    .wr_seq_cut_tag      (wr_seq_cut_tag),
    .q_valid_q           (q_valid_q),
    .s2_push             (s2_push),
    .s2_chan             (s1_q.chan),
    .s2_addr             (s1_q.plan.addr),
    .s2_bytes            (s1_q.plan.bytes),
    .s2_fixed            (s1_q.plan.fixed),
    .s2_desc_last        (s1_q.plan.desc_last),
    .s2_tag              (s1_q.plan.tag)
);
