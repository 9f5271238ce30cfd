// ut_seq_wr_agen_chk: assertions of the write-side address generator, bound to
// ut_seq_wr_agen. Shown plans: bytes 1..BURST_BYTES, no INCR plan across 4 KB, FIXED at a
// word address, the queue's own channel, the head of the older queued descriptor; pops only
// of a shown plan and never with a cut; queues thermometer-coded, never pushed when full,
// holding exactly the plans pushed and not popped or cut (counted per tag here). Loads: one
// per cycle, only where the write side can take one, never with a descriptor already
// waiting; context loads in acceptance order, each giving a tag of which no plan is left
// queued; the context-free rule loads the context at once; a waiting descriptor loads as
// soon as the context ends and no plan of its tag is queued; seq_wr_desc is exactly "a
// descriptor or a plan is held". Each plan entering
// a queue is checked against a walk of the current descriptor kept here (the oldest
// accepted one not ended; row and plane bases from the strides, contiguous addresses in a
// row, bytes within the row and the burst limit of two cycles earlier, FIXED exactly for
// keyhole descriptors, its tag, desc_last exactly on the plan that completes X_LEN x
// Y_COUNT x Z_COUNT bytes). After a cut no plan of that tag is shown or queued until a new
// descriptor with that tag loads; after a drain nothing is shown or held.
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
    input logic    [     NUM_CH-1:0]                  agen_acc_copy_free,
    input logic    [     NUM_CH-1:0]                  seq_wr_plan_valid,
    input logic    [     NUM_CH-1:0]                  seq_wr_desc,
    input logic    [     NUM_CH-1:0]                  wr_seq_plan_pop,
    input logic    [     NUM_CH-1:0]                  wr_seq_cut,
    input logic    [     NUM_CH-1:0]                  wr_seq_cut_tag,
    // design internals: context load strobe, queue valid bits, the plan of stage 2
    input logic    [     NUM_CH-1:0]                  ctx_load,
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
  // Per channel, in acceptance order: the current descriptor (the one the design's context
  // loaded last, until its last plan, a cut or a drain; the checker walks it and gives it
  // its tag) and at most one pending descriptor behind it (accepted, not yet loaded). The
  // design's context load strobe says when a descriptor becomes current; which descriptor,
  // its tag and every check of it are the checker's. Plans in the queue are counted per
  // tag from the pushes, pops and cuts seen here.
  typedef struct {
    longint unsigned dst;
    longint          ys;
    longint          zs;
    longint unsigned xlen;
    longint unsigned ycnt;
    longint unsigned total;
    bit              keyhole;
  } ref_desc_t;

  logic [NUM_CH-1:0] active_q;  // a current descriptor is loaded and not ended
  logic [NUM_CH-1:0] cur_tag_q;  // its tag
  logic [NUM_CH-1:0] pend_q;  // a pending descriptor waits behind it
  logic [NUM_CH-1:0] last_tag_q;  // tag of the last descriptor made current (flips; 0 first)
  logic [NUM_CH-1:0][1:0] blocked_q;  // a cut named this tag since it was last given
  logic [NUM_CH-1:0] new_tag;  // tag of a descriptor made current now
  logic [NUM_CH-1:0] push_tag_q;  // tag of the last plan pushed
  int qcnt_q[NUM_CH][2];  // plans of each tag in the queue
  int qcnt_d[NUM_CH][2];
  ref_desc_t cur_q[NUM_CH];
  ref_desc_t pend_d_q[NUM_CH];
  longint unsigned sum_q[NUM_CH];  // bytes planned so far
  longint unsigned row_left_q[NUM_CH];  // bytes left in the row
  longint unsigned row_q[NUM_CH];  // row index in the plane
  longint unsigned plane_q[NUM_CH];
  longint unsigned next_q[NUM_CH];  // address of the next plan
  ref_desc_t acc_d;  // the descriptor being accepted

  function automatic longint unsigned row_addr(longint unsigned dst, longint ys, longint zs,
                                               longint unsigned r, longint unsigned p);
    return (dst + longint'(r) * ys + longint'(p) * zs) & ADDR_MASK;
  endfunction

  always_comb begin
    acc_d.dst = longint'(acc_agen_load_desc.dst_addr);
    acc_d.ys = longint'($signed(acc_agen_load_desc.dst_y_stride));
    acc_d.zs = longint'($signed(acc_agen_load_desc.dst_z_stride));
    acc_d.xlen = longint'(acc_agen_load_desc.x_len);
    acc_d.ycnt = longint'(acc_agen_load_desc.y_count);
    acc_d.total   = longint'(acc_agen_load_desc.x_len) * longint'(acc_agen_load_desc.y_count)
                  * longint'(acc_agen_load_desc.z_count);
    acc_d.keyhole = acc_agen_load_desc.dst_keyhole;
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_walk
    logic      cut_cur;  // the cut names the checker's current descriptor
    logic      push_c;  // a plan of c enters its queue
    logic      row_end;  // it ends its row
    logic      cur_end;  // the current descriptor ends in this edge
    logic      promote;  // a descriptor becomes current in this edge
    ref_desc_t start_d;  // the descriptor that becomes current

    assign cut_cur    = active_q[c] && wr_seq_cut[c] && (wr_seq_cut_tag[c] == cur_tag_q[c]);
    assign push_c     = s2_push[c];
    assign row_end    = (longint'(s2_bytes) == row_left_q[c]);
    assign cur_end    = active_q[c] && (cut_cur || (push_c && s2_desc_last));
    assign promote    = ctx_load[c] && !ctl_agen_drain[c];
    assign start_d    = pend_q[c] ? pend_d_q[c] : acc_d;
    assign new_tag[c] = !last_tag_q[c];

    // Queue plans per tag after this edge: a cut drops its tag, a pop the head, a push adds.
    always_comb begin
      for (int t = 0; t < 2; t++) begin
        qcnt_d[c][t] = (wr_seq_cut[c] && (wr_seq_cut_tag[c] == 1'(t))) ? 0 : qcnt_q[c][t];
        if (wr_seq_plan_pop[c] && (seq_wr_plan[c].tag == 1'(t))) qcnt_d[c][t] -= 1;
        if (push_c && (s2_tag == 1'(t))) qcnt_d[c][t] += 1;
        if (ctl_agen_drain[c]) qcnt_d[c][t] = 0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[c]   <= 1'b0;
        pend_q[c]     <= 1'b0;
        cur_tag_q[c]  <= 1'b0;
        last_tag_q[c] <= 1'b1;
        blocked_q[c]  <= '0;
        qcnt_q[c][0]  <= 0;
        qcnt_q[c][1]  <= 0;
        push_tag_q[c] <= 1'b0;
      end else begin
        if (push_c) push_tag_q[c] <= s2_tag;
        qcnt_q[c][0] <= qcnt_d[c][0];
        qcnt_q[c][1] <= qcnt_d[c][1];
        if (wr_seq_cut[c]) blocked_q[c][wr_seq_cut_tag[c]] <= 1'b1;
        if (ctl_agen_ring_reset[c]) begin
          last_tag_q[c] <= 1'b1;
          blocked_q[c]  <= '0;
        end
        if (promote) begin
          last_tag_q[c]            <= ctl_agen_ring_reset[c] || new_tag[c];
          blocked_q[c][new_tag[c]] <= 1'b0;
        end
        if (ctl_agen_drain[c]) begin
          active_q[c] <= 1'b0;
          pend_q[c]   <= 1'b0;
        end else if (promote) begin
          active_q[c]  <= 1'b1;
          cur_tag_q[c] <= new_tag[c];
          pend_q[c]    <= pend_q[c] && acc_agen_load[c];
        end else begin
          // the current descriptor may end in the edge a descriptor is accepted to wait
          if (acc_agen_load[c]) pend_q[c] <= 1'b1;
          if (cur_end) active_q[c] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      // The accepted descriptor waits unless it becomes current at once.
      if (acc_agen_load[c] && (!promote || pend_q[c])) begin
        pend_d_q[c] <= acc_d;
      end
      if (promote) begin
        cur_q[c]      <= start_d;
        sum_q[c]      <= 0;
        row_q[c]      <= 0;
        plane_q[c]    <= 0;
        row_left_q[c] <= start_d.keyhole ? start_d.total : start_d.xlen;
        next_q[c]     <= start_d.keyhole ? (start_d.dst & WORD_MASK_L) : start_d.dst;
      end else if (push_c) begin
        sum_q[c] <= sum_q[c] + longint'(s2_bytes);
        if (cur_q[c].keyhole) begin
          row_left_q[c] <= row_left_q[c] - longint'(s2_bytes);
        end else if (!row_end) begin
          row_left_q[c] <= row_left_q[c] - longint'(s2_bytes);
          next_q[c]     <= (next_q[c] + longint'(s2_bytes)) & ADDR_MASK;
        end else if (row_q[c] + 1 < cur_q[c].ycnt) begin
          row_left_q[c] <= cur_q[c].xlen;
          row_q[c] <= row_q[c] + 1;
          next_q[c] <= row_addr(cur_q[c].dst, cur_q[c].ys, cur_q[c].zs, row_q[c] + 1, plane_q[c]);
        end else begin
          row_left_q[c] <= cur_q[c].xlen;
          row_q[c]      <= 0;
          plane_q[c]    <= plane_q[c] + 1;
          next_q[c]     <= row_addr(cur_q[c].dst, cur_q[c].ys, cur_q[c].zs, 0, plane_q[c] + 1);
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

    // A load only where the write side can take it (the MM2MM rule; the acceptance checker
    // checks the rule of each direction).
    a_load_free :
    assert property (@(posedge clk) disable iff (!rst_n) acc_agen_load[c] |-> agen_acc_copy_free[c])
    else $error("ut_seq_wr_agen: channel %0d loaded while its write side is full", c);

    // At most two descriptors on the write side: a load never finds one already waiting.
    a_load_two :
    assert property (@(posedge clk) disable iff (!rst_n)
      acc_agen_load[c] && !ctl_agen_drain[c] |-> !pend_q[c])
    else $error("ut_seq_wr_agen: channel %0d loaded with a descriptor already waiting", c);

    // A descriptor becomes current only once the current one ends, and only one that was
    // accepted: the waiting one first, in acceptance order.
    a_promote_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      promote |-> (!active_q[c] || cur_end) && (pend_q[c] || acc_agen_load[c]))
    else $error("ut_seq_wr_agen: channel %0d context loaded out of descriptor order", c);

    // The tag it gets names nothing that stays: no plan of it is left in the queue.
    a_tag_unique :
    assert property (@(posedge clk) disable iff (!rst_n) promote |-> qcnt_d[c][new_tag[c]] == 0)
    else $error("ut_seq_wr_agen: channel %0d context loaded with a tag still queued", c);

    // The context-free rule (S2MM) means the descriptor is walked at once, never waits.
    a_ctx_free_direct :
    assert property (@(posedge clk) disable iff (!rst_n)
      acc_agen_load[c] && agen_acc_ctx_free[c] && !ctl_agen_drain[c] |-> promote && !pend_q[c])
    else $error("ut_seq_wr_agen: channel %0d context-free descriptor not loaded at once", c);

    // No lost cycle: a waiting descriptor becomes current in the edge the current one ends,
    // unless a plan of the tag it would get is still queued.
    a_next_prompt :
    assert property (@(posedge clk) disable iff (!rst_n)
      pend_q[c] && (!active_q[c] || cur_end) && !ctl_agen_drain[c] && (qcnt_q[c][new_tag[c]] == 0)
      |-> promote)
    else $error("ut_seq_wr_agen: channel %0d waiting descriptor not loaded when it could", c);

    a_ring_reset_idle :
    assert property (@(posedge clk) disable iff (!rst_n) ctl_agen_ring_reset[c] |-> !pend_q[c])
    else $error("ut_seq_wr_agen: channel %0d ring reset with a descriptor waiting", c);

    a_wr_desc :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_wr_desc[c] == (active_q[c] || pend_q[c] || (qcnt_q[c][0] + qcnt_q[c][1] != 0)))
    else $error("ut_seq_wr_agen: channel %0d seq_wr_desc differs from the descriptors held", c);

    a_queue_count :
    assert property (@(posedge clk) disable iff (!rst_n) qcnt_q[c][0] + qcnt_q[c][1] == $countones(
        q_valid_q[c]
    ))
    else $error("ut_seq_wr_agen: channel %0d queue holds other plans than were pushed", c);

    // The head is a plan of a queued tag, of the older one when both are queued.
    a_head_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_wr_plan_valid[c] |-> (qcnt_q[c][seq_wr_plan[c].tag] > 0)
                              && ((qcnt_q[c][!seq_wr_plan[c].tag] == 0)
                                  || (seq_wr_plan[c].tag != push_tag_q[c])))
    else $error("ut_seq_wr_agen: channel %0d shows a plan out of descriptor order", c);

    // ---------------------------------------------------------------- plans entering a queue
    a_push_chan :
    assert property (@(posedge clk) disable iff (!rst_n) push_c |-> s2_chan == CH_W'(c))
    else $error("ut_seq_wr_agen: channel %0d pushed a plan of another channel", c);

    a_push_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      push_c |-> active_q[c] && (s2_tag == cur_tag_q[c]) && !blocked_q[c][s2_tag])
    else $error("ut_seq_wr_agen: channel %0d plan without a live descriptor of its tag", c);

    a_push_fixed :
    assert property (@(posedge clk) disable iff (!rst_n) push_c |-> s2_fixed == cur_q[c].keyhole)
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
      push_c |-> s2_desc_last == (sum_q[c] + longint'(s2_bytes) == cur_q[c].total))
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
    .agen_acc_copy_free  (agen_acc_copy_free),
    .seq_wr_plan_valid   (seq_wr_plan_valid),
    .seq_wr_desc         (seq_wr_desc),
    .wr_seq_plan_pop     (wr_seq_plan_pop),
    .wr_seq_cut          (wr_seq_cut),
    .wr_seq_cut_tag      (wr_seq_cut_tag),
    .ctx_load            (ctx_load),
    .q_valid_q           (q_valid_q),
    .s2_push             (s2_push),
    .s2_chan             (s1_q.chan),
    .s2_addr             (s1_q.plan.addr),
    .s2_bytes            (s1_q.plan.bytes),
    .s2_fixed            (s1_q.plan.fixed),
    .s2_desc_last        (s1_q.plan.desc_last),
    .s2_tag              (s1_q.plan.tag)
);
