// ut_seq_wr_agen: write-side 3-D address generator of the transfer sequencer.
// One destination context, one next entry (a copy descriptor accepted behind the context's)
// and one plan queue of WPLAN_DEPTH entries per channel (flops). The context loads from the
// next entry, else from the acceptance, in the edge it frees (a 2:1 multiplexer); the tag
// flips at each context load, once no plan of the tag it gives is queued.
// A round-robin arbiter picks, each cycle, one channel with a valid context, room in its
// queue and no plan in stage 1. Stage 1 (the pick cycle) reads that context and computes
// one write burst plan: bytes = minimum of the bytes to the next 4 KB boundary, to the next
// write-burst-limit boundary and to the row end; a keyhole (FIXED) plan takes the word
// address and the minimum of the limit and the bytes left. Stage 2 pushes the plan into the
// channel's queue (shown the next cycle) and updates the context. Load to first plan shown:
// 3 cycles. seq_wr_plan_valid/seq_wr_plan are the queue heads (flops, no ready: the writer
// pops with wr_seq_plan_pop). wr_seq_cut (registered pulse) drops the plans of one
// descriptor and frees the context if it holds it; a drain drops the context, the next
// entry and the plans. At most two tagged descriptors per channel (1-bit tag). A fill
// descriptor's plans are a copy's; its first plan is marked (fill_first) so that
// agen_fill_head (from flops) tells the fill path when the plan-queue head is that plan.
module ut_seq_wr_agen
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_seq_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // configuration and control
    input  axi_attr_t [     NUM_CH-1:0] regs_agen_attr,        // AXI attributes
    input  logic      [BURST_LOG_W-1:0] regs_agen_burst_log2,  // write burst limit, log2 beats
    input  logic      [     NUM_CH-1:0] ctl_agen_drain,
    input  logic      [     NUM_CH-1:0] ctl_agen_ring_reset,
    // context load from the acceptance logic
    input  logic      [     NUM_CH-1:0] acc_agen_load,         // S2MM or MM2MM descriptor of c
    // Source, completion and packet fields of the descriptor are not used here.
    // verilator lint_off UNUSEDSIGNAL
    input  desc_t                       acc_agen_load_desc,
    // verilator lint_on UNUSEDSIGNAL
    output logic      [     NUM_CH-1:0] agen_acc_ctx_free,     // the context may load (S2MM)
    output logic      [     NUM_CH-1:0] agen_acc_copy_free,    // context or next entry (MM2MM)
    output logic      [     NUM_CH-1:0] agen_ctl_busy,         // c has a context or plans
    output logic      [     NUM_CH-1:0] agen_fill_head,        // head plan: a fill's first
    // write burst plans to the writers
    output logic      [     NUM_CH-1:0] seq_wr_plan_valid,
    output wr_cmd_t   [     NUM_CH-1:0] seq_wr_plan,
    output logic      [     NUM_CH-1:0] seq_wr_desc,
    input  logic      [     NUM_CH-1:0] wr_seq_plan_pop,
    input  logic      [     NUM_CH-1:0] wr_seq_cut,
    input  logic      [     NUM_CH-1:0] wr_seq_cut_tag
);

  // ---------------------------------------------------------------- constants
  localparam int PAGE_W = 12;  // 4 KB boundary
  localparam int COUNT_W = 16;  // Y_COUNT, Z_COUNT
  localparam int XLEN_W = 32;
  localparam int QD = WPLAN_DEPTH;  // plan queue entries per channel
  localparam int QCNT_W = $clog2(QD + 1);

  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);
  localparam logic TAG_RESET = 1'b1;  // so the first descriptor after reset has tag 0

  if (QD < 1 || QD > 4) begin : g_chk_depth
    $fatal(1, "ut_seq_wr_agen: WPLAN_DEPTH must be 1 to 4 (queues compare every entry)");
  end

  // ---------------------------------------------------------------- types
  // Context fields fixed for the whole descriptor (loaded at acceptance).
  // Keyhole destination (FIXED plans, strides ignored), strides, row length and count.
  typedef seq_side_t ctx_desc_t;

  // Context fields the walk updates: ut_seq_pkg.
  typedef seq_walk_t ctx_walk_t;

  // Next entry: the load values of a context.
  typedef struct packed {
    logic      fill;  // a fill descriptor
    ctx_desc_t desc;
    ctx_walk_t walk;
  } nxt_t;

  // One queued plan. The channel number and the attributes are added at the queue head
  // (the channel is the queue's, the attributes are a shadow that is constant while the
  // channel has work).
  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [BBYTES_W-1:0] bytes;
    logic                fixed;
    logic                desc_last;
    logic                tag;
    logic                fill_first;  // the first plan of a fill descriptor
  } plan_t;

  // Stage-1 registers: the plan and the context operands of stage 2.
  typedef struct packed {
    logic [CH_W-1:0]    chan;
    plan_t              plan;
    logic               row_end;      // the plan ends the row
    logic               last_row;     // the row is the last of its plane
    logic [XLEN_W-1:0]  x_len;
    logic [COUNT_W-1:0] y_count;
    logic [ADDR_W-1:0]  row_next;     // row_base + Y_STRIDE, computed in stage 1
    logic [ADDR_W-1:0]  plane_after;  // plane_next + Z_STRIDE, computed in stage 1
    ctx_walk_t          walk;
  } s1_t;

  // ---------------------------------------------------------------- state
  logic      [NUM_CH-1:0]         ctx_valid_q;
  logic      [NUM_CH-1:0]         tag_q;  // tag of the descriptor last loaded into the context
  logic      [NUM_CH-1:0]         fill_q;  // the context is a fill whose first plan is to come
  ctx_desc_t [NUM_CH-1:0]         ctx_desc_q;
  ctx_walk_t [NUM_CH-1:0]         ctx_walk_q;
  logic      [NUM_CH-1:0]         nxt_valid_q;  // the next entry holds a descriptor (no tag yet)
  nxt_t      [NUM_CH-1:0]         nxt_q;
  logic      [NUM_CH-1:0][QD-1:0] q_valid_q;  // thermometer: entries 0..n-1 hold plans
  plan_t     [NUM_CH-1:0][QD-1:0] q_plan_q;  // entry 0 is the head

  logic                           s1_valid_q;
  s1_t                            s1_q;

  // ---------------------------------------------------------------- per-channel status
  logic      [NUM_CH-1:0]         s1_hold;  // stage 1 (stage-2 input) holds a plan of c
  logic      [NUM_CH-1:0]         s2_end;  // it is the last plan of c's context
  logic      [NUM_CH-1:0]         cut_ctx;  // the cut names the context's descriptor
  logic      [NUM_CH-1:0]         cut_s2;  // the cut names the plan in stage 2
  logic      [NUM_CH-1:0]         s2_push;  // the plan in stage 2 enters c's queue
  logic      [NUM_CH-1:0]         q_room;  // the queue has a free entry
  logic      [NUM_CH-1:0]         q_prev;  // the queue holds plans of an older descriptor
  logic      [NUM_CH-1:0]         ctx_frees;  // the context may load in this edge
  logic      [NUM_CH-1:0]         ctx_from_nxt;  // the context loads from the next entry
  logic      [NUM_CH-1:0]         ctx_from_acc;  // the context loads from the acceptance
  logic      [NUM_CH-1:0]         nxt_from_acc;  // the next entry loads from the acceptance
  logic      [NUM_CH-1:0]         ctx_load;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      s1_hold[c] = s1_valid_q && (s1_q.chan == CH_W'(c));
      s2_end[c]  = s1_hold[c] && s1_q.plan.desc_last;
      cut_ctx[c] = wr_seq_cut[c] && (wr_seq_cut_tag[c] == tag_q[c]);
      cut_s2[c]  = wr_seq_cut[c] && (wr_seq_cut_tag[c] == s1_q.plan.tag);
      s2_push[c] = s1_hold[c] && !ctl_agen_drain[c] && !cut_s2[c];
      q_room[c]  = !q_valid_q[c][QD-1];
      q_prev[c]  = 1'b0;
      for (int i = 0; i < QD; i++) begin
        q_prev[c] = q_prev[c] || (q_valid_q[c][i] && (q_plan_q[c][i].tag != tag_q[c]));
      end
    end
  end

  // A descriptor gets its tag when it loads into the context: the tag of the descriptor
  // before the context's, so the context loads only while the queue holds no plan of that
  // older descriptor (q_prev low); the context and the queue then never hold two
  // descriptors with one tag, and a cut names one descriptor only. The context may load
  // while its last plan is in stage 2 (the plan leaves the context in that edge), so a
  // descriptor posted ahead gets its first plan three cycles after the previous
  // descriptor's last one. An S2MM descriptor (cut by tag) is accepted only when it loads
  // into the context at once; an MM2MM one (never cut) is accepted whenever the next entry
  // is empty and waits there, untagged, if the context cannot take it. Both from flops.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      agen_acc_ctx_free[c]  = (!ctx_valid_q[c] || s2_end[c]) && !nxt_valid_q[c] && !q_prev[c];
      agen_acc_copy_free[c] = !nxt_valid_q[c];
    end
  end

  // Load routing. The context frees when it is empty, its last plan leaves stage 2 or a cut
  // names it, and may load then if no plan of the tag it would give is queued. It takes the
  // next entry if that is full (acceptance order: the next entry is older than any
  // descriptor being accepted, and is never full when one is accepted), else the accepted
  // descriptor, which otherwise goes to the next entry. A drain overrides all of them.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      ctx_frees[c]    = (!ctx_valid_q[c] || s2_end[c] || cut_ctx[c]) && !q_prev[c];
      ctx_from_nxt[c] = nxt_valid_q[c] && ctx_frees[c];
      ctx_from_acc[c] = acc_agen_load[c] && !nxt_valid_q[c] && ctx_frees[c];
      nxt_from_acc[c] = acc_agen_load[c] && !ctx_from_acc[c];
      ctx_load[c]     = ctx_from_nxt[c] || ctx_from_acc[c];
    end
  end

  // ---------------------------------------------------------------- arbitration
  // Requests from flops and the registered cut: a channel in stage 1 is not picked again
  // until its update is visible (no address add and length computation in one cycle), so
  // no plan of a requesting channel is in the pipeline and the queue count alone gives the
  // room. A pop in this cycle is not counted (the room comes from flops).
  logic [NUM_CH-1:0] arb_req;
  logic              arb_valid;
  logic [NUM_CH-1:0] arb_grant;
  logic [  CH_W-1:0] arb_chan;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      arb_req[c] = ctx_valid_q[c] && !s1_hold[c] && q_room[c] && !ctl_agen_drain[c] && !cut_ctx[c];
    end
  end

  ut_rr_arb #(
      .N(NUM_CH)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (arb_req),
      .advance    (1'b1),
      .grant_valid(arb_valid),
      .grant      (arb_grant),
      .grant_idx  (arb_chan)
  );

  // ---------------------------------------------------------------- context load and update
  ctx_desc_t              load_desc;
  ctx_walk_t              load_walk;
  nxt_t                   load_nxt;  // the next entry's value from the acceptance
  ctx_desc_t [NUM_CH-1:0] ctx_desc_d;  // context load: next entry or acceptance
  ctx_walk_t [NUM_CH-1:0] ctx_walk_d;
  ctx_walk_t              s2_walk;

  // Load values. Non-keyhole: the first row starts at DST_ADDR and the next plane at
  // DST_ADDR + DST_Z_STRIDE (one add, from the fetcher's output flops). Keyhole: the word
  // address, the whole descriptor as one row.
  always_comb begin
    load_desc.fixed    = acc_agen_load_desc.dst_keyhole;
    load_desc.y_stride = acc_agen_load_desc.dst_y_stride;
    load_desc.z_stride = acc_agen_load_desc.dst_z_stride;
    load_desc.x_len    = acc_agen_load_desc.x_len;
    load_desc.y_count  = acc_agen_load_desc.y_count;
  end

  always_comb begin
    load_walk = seq_walk_load(
      acc_agen_load_desc.dst_addr,
      acc_agen_load_desc.dst_z_stride,
      acc_agen_load_desc.x_len,
      acc_agen_load_desc.y_count,
      acc_agen_load_desc.z_count,
      acc_agen_load_desc.bytes,
      acc_agen_load_desc.dst_keyhole
    );
    load_nxt.fill = acc_agen_load_desc.fill;
    load_nxt.desc = load_desc;
    load_nxt.walk = load_walk;
  end

  // The context load is a 2:1 multiplexer selected by the next entry's valid flag (a flop):
  // the next entry's fields or the acceptance's.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_load
    assign ctx_desc_d[c] = nxt_valid_q[c] ? nxt_q[c].desc : load_desc;
    assign ctx_walk_d[c] = nxt_valid_q[c] ? nxt_q[c].walk : load_walk;
  end

  // Valid flags: a drain drops the context and the next entry; the context loads (also in
  // the edge where its last plan leaves stage 2), or a cut of its tag or its last plan frees
  // it; the next entry fills from an acceptance and empties into the context. The tag flips
  // at each context load (the descriptor's tag is given there); a ring reset (end
  // of an abort, the channel idle) returns it to its reset value, so the first descriptor
  // after an abort has tag 0 as after reset.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ctx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_valid_q[c] <= 1'b0;
      end else if (ctl_agen_drain[c]) begin
        ctx_valid_q[c] <= 1'b0;
      end else if (ctx_load[c]) begin
        ctx_valid_q[c] <= 1'b1;
      end else if (cut_ctx[c] || s2_end[c]) begin
        ctx_valid_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        nxt_valid_q[c] <= 1'b0;
      end else if (ctl_agen_drain[c]) begin
        nxt_valid_q[c] <= 1'b0;
      end else if (nxt_from_acc[c]) begin
        nxt_valid_q[c] <= 1'b1;
      end else if (ctx_from_nxt[c]) begin
        nxt_valid_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_q[c] <= TAG_RESET;
      end else if (ctl_agen_ring_reset[c]) begin
        tag_q[c] <= TAG_RESET;
      end else if (ctx_load[c] && !ctl_agen_drain[c]) begin
        tag_q[c] <= !tag_q[c];
      end
    end

    always_ff @(posedge clk) begin
      if (nxt_from_acc[c]) begin
        nxt_q[c] <= load_nxt;
      end
    end

    // The fill flag of the context: set by the load of a fill descriptor, cleared when its
    // first plan is picked (the pick is never in a load edge: a picked channel has a valid
    // context, no plan in stage 1 and no cut, so its context cannot free in that edge).
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_q[c] <= 1'b0;
      end else if (ctl_agen_drain[c]) begin
        fill_q[c] <= 1'b0;
      end else if (ctx_load[c]) begin
        fill_q[c] <= nxt_valid_q[c] ? nxt_q[c].fill : acc_agen_load_desc.fill;
      end else if (arb_grant[c]) begin
        fill_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (ctx_load[c]) begin
        ctx_desc_q[c] <= ctx_desc_d[c];
      end
    end

    // The update of a plan that a cut or a drain drops is harmless: the context is freed or
    // reloaded.
    always_ff @(posedge clk) begin
      if (ctx_load[c]) begin
        ctx_walk_q[c] <= ctx_walk_d[c];
      end else if (s1_hold[c] && !s1_q.plan.desc_last) begin
        ctx_walk_q[c] <= s2_walk;
      end
    end
  end

  // ---------------------------------------------------------------- stage 1: plan length
  seq_ctx_t  [NUM_CH-1:0] ctx_view;  // the side and walk fields stage 1 reads
  seq_ctx_t               p_ctx;  // those of the picked channel
  ctx_desc_t              p_desc;
  ctx_walk_t              p_walk;
  logic                   p_tag;
  logic                   p_fill;
  logic                   s1_row_end;
  logic                   s1_last_row;
  logic                   s1_last_plane;
  s1_t                    s1_d;

  // The sequencer's shared AND-OR select (ut_seq_pkg) on the one-hot grant (no index
  // decode on the path), the tag beside it.
  always_comb begin
    p_tag  = 1'b0;
    p_fill = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      ctx_view[c].side = ctx_desc_q[c];
      ctx_view[c].walk = ctx_walk_q[c];
      p_tag            = p_tag | (arb_grant[c] && tag_q[c]);
      p_fill           = p_fill | (arb_grant[c] && fill_q[c]);
    end
    p_ctx  = seq_ctx_sel(ctx_view, arb_grant);
    p_desc = p_ctx.side;
    p_walk = p_ctx.walk;
  end

  // Burst length: the three boundary compares in parallel, then a select.
  logic [BBYTES_W-1:0] s1_len_bytes;
  logic                s1_len_row_end;

  ut_seq_burst u_burst (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_burst_log2(regs_agen_burst_log2),
      .s1_addr_page  (p_walk.addr[PAGE_W-1:0]),
      .s1_row_left   (p_walk.row_left),
      .s1_fixed      (p_desc.fixed),
      .s1_bytes      (s1_len_bytes),
      .s1_row_end    (s1_len_row_end)
  );

  always_comb begin
    s1_row_end    = s1_len_row_end;
    s1_last_row   = (p_walk.rows_left == COUNT_ONE);
    s1_last_plane = (p_walk.planes_left == COUNT_ONE);
  end

  always_comb begin
    s1_d.chan            = arb_chan;
    s1_d.plan.addr       = p_walk.addr;
    s1_d.plan.bytes      = s1_len_bytes;
    s1_d.plan.fixed      = p_desc.fixed;
    s1_d.plan.desc_last  = s1_row_end && s1_last_row && s1_last_plane;
    s1_d.plan.tag        = p_tag;
    s1_d.plan.fill_first = p_fill;
    s1_d.row_end         = s1_row_end;
    s1_d.last_row        = s1_last_row;
    s1_d.x_len           = p_desc.x_len;
    s1_d.y_count         = p_desc.y_count;
    s1_d.walk            = p_walk;
    // The next row base and the plane after next need only the context, so they are added
    // here beside the plan length; stage 2 keeps one add (the next byte) and a select.
    s1_d.row_next        = p_walk.row_base + ADDR_W'($signed(p_desc.y_stride));
    s1_d.plane_after     = p_walk.plane_next + ADDR_W'($signed(p_desc.z_stride));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= arb_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_valid) begin
      s1_q <= s1_d;
    end
  end

  // ---------------------------------------------------------------- stage 2: context update
  // One 48-bit add (next byte) beside the row and plane bases of stage 1, then a select.
  always_comb begin
    s2_walk = seq_walk_step(
      s1_q.walk,
      s1_q.plan.bytes,
      s1_q.plan.fixed,
      s1_q.row_end,
      s1_q.last_row,
      s1_q.x_len,
      s1_q.y_count,
      s1_q.row_next,
      s1_q.plane_after
    );
  end

  // ---------------------------------------------------------------- plan queues
  // Per channel, the entries that stay (not popped, not of the cut tag) move down to the
  // lowest positions in their order and the plan of stage 2 goes behind them. The room was
  // counted when the plan was picked, so the push always finds a free entry. A drain
  // empties the queue.
  logic  [NUM_CH-1:0][QD-1:0] q_keep;
  logic  [NUM_CH-1:0][QD-1:0] q_valid_d;
  plan_t [NUM_CH-1:0][QD-1:0] q_plan_d;
  logic  [NUM_CH-1:0]         q_en;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < QD; i++) begin
        q_keep[c][i] = q_valid_q[c][i] && !(i == 0 && wr_seq_plan_pop[c])
                    && !(wr_seq_cut[c] && (q_plan_q[c][i].tag == wr_seq_cut_tag[c]));
      end
      q_en[c] = wr_seq_plan_pop[c] || wr_seq_cut[c] || s2_push[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic [    QD-1:0][QCNT_W-1:0] rank;  // entries kept below entry i
      logic [QCNT_W-1:0]             kept;  // entries kept
      kept = '0;
      for (int i = 0; i < QD; i++) begin
        rank[i] = kept;
        kept    = kept + QCNT_W'(q_keep[c][i]);
      end
      for (int j = 0; j < QD; j++) begin
        q_valid_d[c][j] = 1'b0;
        q_plan_d[c][j]  = q_plan_q[c][j];
        for (int i = j; i < QD; i++) begin
          if (q_keep[c][i] && (rank[i] == QCNT_W'(j))) begin
            q_valid_d[c][j] = 1'b1;
            q_plan_d[c][j]  = q_plan_q[c][i];
          end
        end
        if (s2_push[c] && (kept == QCNT_W'(j))) begin
          q_valid_d[c][j] = 1'b1;
          q_plan_d[c][j]  = s1_q.plan;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_queue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        q_valid_q[c] <= '0;
      end else if (ctl_agen_drain[c]) begin
        q_valid_q[c] <= '0;
      end else if (q_en[c]) begin
        q_valid_q[c] <= q_valid_d[c];
      end
    end

    always_ff @(posedge clk) begin
      if (q_en[c]) begin
        q_plan_q[c] <= q_plan_d[c];
      end
    end
  end

  // ---------------------------------------------------------------- outputs
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      seq_wr_plan_valid[c]     = q_valid_q[c][0];
      seq_wr_plan[c].chan      = CH_W'(c);
      seq_wr_plan[c].addr      = q_plan_q[c][0].addr;
      seq_wr_plan[c].bytes     = q_plan_q[c][0].bytes;
      seq_wr_plan[c].fixed     = q_plan_q[c][0].fixed;
      seq_wr_plan[c].desc_last = q_plan_q[c][0].desc_last;
      seq_wr_plan[c].tag       = q_plan_q[c][0].tag;
      seq_wr_plan[c].attr      = regs_agen_attr[c];
      seq_wr_desc[c]           = ctx_valid_q[c] || nxt_valid_q[c] || q_valid_q[c][0];
      agen_fill_head[c]        = q_valid_q[c][0] && q_plan_q[c][0].fill_first;
      agen_ctl_busy[c]         = ctx_valid_q[c] || nxt_valid_q[c] || s1_hold[c] || q_valid_q[c][0];
    end
  end

endmodule
