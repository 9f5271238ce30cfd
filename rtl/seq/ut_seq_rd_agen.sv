// ut_seq_rd_agen: read-side 3-D address generator of the transfer sequencer.
// One context per channel in flops. Stage 1 (cycle G, the grant visible) reads the granted
// channel's context and computes one burst: bytes = minimum of the bytes to the next 4 KB
// boundary, to the next burst-limit boundary and to the row end; a keyhole (FIXED) burst
// takes the word address and the minimum of the burst limit and the bytes left. Stage 2
// (cycle G+1) drives seq_rd_valid/seq_rd_cmd from the stage-1 registers and updates the
// context (visible in G+2). Grant to command: one cycle; no ready (the scheduler counted
// the room). A grant that finds no context, or a draining channel, is dropped. A context of
// an MM2MM channel gives copy bursts (rd_cmd.copy): each descriptor is its own packet.
module ut_seq_rd_agen
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // configuration and control
    input logic [NUM_CH-1:0] regs_agen_lat_class,  // channel is latency class
    input logic [NUM_CH-1:0] regs_agen_copy,  // channel is MM2MM (copy consumer)
    input axi_attr_t [NUM_CH-1:0] regs_agen_attr,  // AXI attributes
    input logic [BURST_LOG_W-1:0] regs_agen_burst_log2,  // read burst limit, log2 beats
    input logic [NUM_CH-1:0] ctl_agen_drain,
    input logic [NUM_CH-1:0] ctl_agen_halt,
    input logic [NUM_CH-1:0] ctl_agen_ring_reset,
    // context load from the acceptance logic
    input logic [NUM_CH-1:0] acc_agen_load,  // accepted descriptor of c needs bursts
    input logic acc_agen_load_null,  // it only carries a null burst
    // Destination, tag and completion fields of the descriptor are not used here.
    // verilator lint_off UNUSEDSIGNAL
    input desc_t acc_agen_load_desc,
    // verilator lint_on UNUSEDSIGNAL
    output logic [NUM_CH-1:0] agen_acc_ctx_valid,  // context of the channel in use
    output logic [NUM_CH-1:0] agen_acc_pkt_open,  // a burst issued since pkt_last
    // scheduler
    input seq_grant_t sched_seq_grant,  // chan_1h selects the context
    output logic [NUM_CH-1:0] agen_seq_s1_hold,  // the stage-1 registers hold c
    // read burst commands
    output logic seq_rd_valid,
    output rd_cmd_t seq_rd_cmd
);

  // ---------------------------------------------------------------- constants
  localparam int PAGE_W = 12;  // 4 KB boundary
  localparam int COUNT_W = 16;  // Y_COUNT, Z_COUNT
  localparam int XLEN_W = 32;

  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);


  // ---------------------------------------------------------------- types
  // Context fields fixed for the whole descriptor (loaded at acceptance).
  typedef struct packed {
    logic      null_burst;  // only a null burst is due
    logic      copy;        // MM2MM: copy bursts
    logic      eop;         // the descriptor ends a packet (always for a copy)
    seq_side_t side;        // keyhole, strides, row length and count of the source
  } ctx_desc_t;

  // Context fields the walk updates: ut_seq_pkg.
  typedef seq_walk_t ctx_walk_t;

  // Stage-1 registers: the burst and the context operands of stage 2.
  typedef struct packed {
    logic [CH_W-1:0]     chan;
    logic [ADDR_W-1:0]   addr;
    logic [BBYTES_W-1:0] bytes;
    logic                fixed;
    logic                lat;
    logic                copy;
    logic                pkt_first;
    logic                pkt_last;
    logic                desc_last;
    logic                ctx_end;      // last burst of the context (or its null burst)
    logic                row_end;      // the burst ends the row
    logic                last_row;     // the row is the last of its plane
    axi_attr_t           attr;
    logic [XLEN_W-1:0]   x_len;
    logic [COUNT_W-1:0]  y_count;
    logic [ADDR_W-1:0]   row_next;     // row_base + Y_STRIDE, computed in stage 1
    logic [ADDR_W-1:0]   plane_after;  // plane_next + Z_STRIDE, computed in stage 1
    ctx_walk_t           walk;
  } s1_t;

  // ---------------------------------------------------------------- contexts
  logic      [NUM_CH-1:0] ctx_valid_q;
  logic      [NUM_CH-1:0] pkt_open_q;
  ctx_desc_t [NUM_CH-1:0] ctx_desc_q;
  ctx_walk_t [NUM_CH-1:0] ctx_walk_q;

  ctx_desc_t              load_desc;
  ctx_desc_t [NUM_CH-1:0] load_desc_ch;  // with the channel's direction
  ctx_walk_t              load_walk;
  logic      [NUM_CH-1:0] load_en;

  logic                   s1_valid_q;
  s1_t                    s1_q;
  ctx_walk_t              s2_walk;
  logic      [NUM_CH-1:0] s2_hit;  // stage 2 works on channel c
  logic      [NUM_CH-1:0] s2_upd_en;  // update the walk fields of channel c
  logic      [NUM_CH-1:0] s2_end;  // the context of c ends with this burst

  // Load values. Non-keyhole: the first row starts at SRC_ADDR and the next plane at
  // SRC_ADDR + SRC_Z_STRIDE (one add, from the fetcher's output flops). Keyhole: the word
  // address, the whole descriptor as one row.
  always_comb begin
    load_desc.null_burst    = acc_agen_load_null;
    load_desc.copy          = 1'b0;
    load_desc.eop           = acc_agen_load_desc.eop;
    load_desc.side.fixed    = acc_agen_load_desc.src_keyhole;
    load_desc.side.y_stride = acc_agen_load_desc.src_y_stride;
    load_desc.side.z_stride = acc_agen_load_desc.src_z_stride;
    load_desc.side.x_len    = acc_agen_load_desc.x_len;
    load_desc.side.y_count  = acc_agen_load_desc.y_count;
  end

  // The direction is a shadow, constant while the channel has work: taken per channel at
  // the load (no channel multiplexer). A copy descriptor is a whole packet of the copy order
  // (pkt_last with desc_last), whatever its EOP flag, which only goes to the record.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      load_desc_ch[c]      = load_desc;
      load_desc_ch[c].copy = regs_agen_copy[c];
      load_desc_ch[c].eop  = load_desc.eop || regs_agen_copy[c];
    end
  end

  always_comb begin
    load_walk = seq_walk_load(
      acc_agen_load_desc.src_addr,
      acc_agen_load_desc.src_z_stride,
      acc_agen_load_desc.x_len,
      acc_agen_load_desc.y_count,
      acc_agen_load_desc.z_count,
      acc_agen_load_desc.bytes,
      acc_agen_load_desc.src_keyhole
    );
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      load_en[c]   = acc_agen_load[c];
      s2_hit[c]    = s1_valid_q && (s1_q.chan == CH_W'(c));
      s2_end[c]    = s2_hit[c] && s1_q.ctx_end;
      s2_upd_en[c] = s2_hit[c] && !s1_q.ctx_end && !ctl_agen_drain[c];
    end
  end

  // Valid and packet-open flags. A drain drops the context; the burst in stage 2 still
  // goes out. The packet-open flag clears on a drain, at a ring reset, and in a halt once
  // the channel is idle (the packer then closes the open packet).
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ctx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_valid_q[c] <= 1'b0;
      end else if (ctl_agen_drain[c]) begin
        ctx_valid_q[c] <= 1'b0;
      end else if (load_en[c]) begin
        ctx_valid_q[c] <= 1'b1;
      end else if (s2_end[c]) begin
        ctx_valid_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pkt_open_q[c] <= 1'b0;
      end else if (ctl_agen_drain[c] || ctl_agen_ring_reset[c]) begin
        pkt_open_q[c] <= 1'b0;
      end else if (ctl_agen_halt[c] && !ctx_valid_q[c] && !s2_hit[c]) begin
        pkt_open_q[c] <= 1'b0;
      end else if (s2_hit[c]) begin
        pkt_open_q[c] <= !s1_q.pkt_last;
      end
    end

    always_ff @(posedge clk) begin
      if (load_en[c]) begin
        ctx_desc_q[c] <= load_desc_ch[c];
      end
    end

    always_ff @(posedge clk) begin
      if (load_en[c]) begin
        ctx_walk_q[c] <= load_walk;
      end else if (s2_upd_en[c]) begin
        ctx_walk_q[c] <= s2_walk;
      end
    end
  end

  assign agen_acc_ctx_valid = ctx_valid_q;
  assign agen_acc_pkt_open  = pkt_open_q;

  // ---------------------------------------------------------------- stage 1: burst length
  seq_ctx_t  [NUM_CH-1:0] ctx_view;  // the side and walk fields stage 1 reads
  seq_ctx_t               g_sel;  // those of the granted channel
  seq_side_t              g_side;
  ctx_walk_t              g_walk;
  logic                   s1_take;
  logic                   s1_row_end;
  logic                   s1_last_row;
  logic                   s1_last_plane;
  logic                   s1_desc_end;
  s1_t                    s1_d;

  // The granted channel's context and flags by an AND-OR select on the grant register's
  // one-hot copy of the channel (zero without a grant, so every selected field is zero
  // then; stage 1 loads only on s1_take): the side and walk fields by the sequencer's
  // shared select (ut_seq_pkg), the read side's own flags beside it.
  logic                   g_null;  // only a null burst is due on the granted channel
  logic                   g_copy;
  logic                   g_eop;
  logic                   g_lat;  // latency class of the granted channel
  axi_attr_t              g_attr;
  logic                   g_open;  // packet open on the granted channel
  logic                   g_take;  // the granted channel has a context and is not draining

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      ctx_view[c].side = ctx_desc_q[c].side;
      ctx_view[c].walk = ctx_walk_q[c];
    end
    g_sel  = seq_ctx_sel(ctx_view, sched_seq_grant.chan_1h);
    g_side = g_sel.side;
    g_walk = g_sel.walk;
  end

  always_comb begin
    g_null = 1'b0;
    g_copy = 1'b0;
    g_eop  = 1'b0;
    g_lat  = 1'b0;
    g_attr = '0;
    g_open = 1'b0;
    g_take = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      g_null = g_null | (ctx_desc_q[c].null_burst && sched_seq_grant.chan_1h[c]);
      g_copy = g_copy | (ctx_desc_q[c].copy && sched_seq_grant.chan_1h[c]);
      g_eop  = g_eop | (ctx_desc_q[c].eop && sched_seq_grant.chan_1h[c]);
      g_attr = g_attr | (regs_agen_attr[c] & {$bits(axi_attr_t) {sched_seq_grant.chan_1h[c]}});
      g_lat  = g_lat | (regs_agen_lat_class[c] && sched_seq_grant.chan_1h[c]);
      g_open = g_open | (pkt_open_q[c] && sched_seq_grant.chan_1h[c]);
      g_take = g_take | (ctx_valid_q[c] && !ctl_agen_drain[c] && sched_seq_grant.chan_1h[c]);
    end
  end

  assign s1_take = sched_seq_grant.valid && g_take;

  // Burst length: the three boundary compares in parallel, then a select.
  logic [BBYTES_W-1:0] s1_len_bytes;
  logic                s1_len_row_end;

  ut_seq_burst u_burst (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_burst_log2(regs_agen_burst_log2),
      .s1_addr_page  (g_walk.addr[PAGE_W-1:0]),
      .s1_row_left   (g_walk.row_left),
      .s1_fixed      (g_side.fixed),
      .s1_bytes      (s1_len_bytes),
      .s1_row_end    (s1_len_row_end)
  );

  always_comb begin
    s1_row_end    = s1_len_row_end;
    s1_last_row   = (g_walk.rows_left == COUNT_ONE);
    s1_last_plane = (g_walk.planes_left == COUNT_ONE);
    s1_desc_end   = s1_row_end && s1_last_row && s1_last_plane;
  end

  // Stage-1 register contents. A null burst: 0 bytes, pkt_last, not desc_last.
  always_comb begin
    s1_d.chan        = sched_seq_grant.chan;
    s1_d.addr        = g_walk.addr;
    s1_d.fixed       = g_side.fixed && !g_null;
    s1_d.lat         = g_lat;
    s1_d.copy        = g_copy;
    s1_d.attr        = g_attr;
    s1_d.pkt_first   = !g_open;
    s1_d.row_end     = s1_row_end;
    s1_d.last_row    = s1_last_row;
    s1_d.x_len       = g_side.x_len;
    s1_d.y_count     = g_side.y_count;
    s1_d.walk        = g_walk;
    // The next row base and the plane after next depend on the context only, so they are
    // added here beside the burst length; stage 2 keeps one add (the next byte) and a select.
    s1_d.row_next    = g_walk.row_base + ADDR_W'($signed(g_side.y_stride));
    s1_d.plane_after = g_walk.plane_next + ADDR_W'($signed(g_side.z_stride));
    if (g_null) begin
      s1_d.bytes     = '0;
      s1_d.pkt_last  = 1'b1;
      s1_d.desc_last = 1'b0;
      s1_d.ctx_end   = 1'b1;
    end else begin
      s1_d.bytes     = s1_len_bytes;
      s1_d.pkt_last  = g_eop && s1_desc_end;
      s1_d.desc_last = s1_desc_end;
      s1_d.ctx_end   = s1_desc_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s1_take;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_take) begin
      s1_q <= s1_d;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      agen_seq_s1_hold[c] = s2_hit[c];
    end
  end

  // ---------------------------------------------------------------- stage 2: command
  always_comb begin
    seq_rd_valid         = s1_valid_q;
    seq_rd_cmd.chan      = s1_q.chan;
    seq_rd_cmd.addr      = s1_q.addr;
    seq_rd_cmd.bytes     = s1_q.bytes;
    seq_rd_cmd.fixed     = s1_q.fixed;
    seq_rd_cmd.lat       = s1_q.lat;
    seq_rd_cmd.copy      = s1_q.copy;
    seq_rd_cmd.pkt_first = s1_q.pkt_first;
    seq_rd_cmd.pkt_last  = s1_q.pkt_last;
    seq_rd_cmd.desc_last = s1_q.desc_last;
    seq_rd_cmd.attr      = s1_q.attr;
  end

  // ---------------------------------------------------------------- stage 2: context update
  // One 48-bit add (next byte) beside the row and plane bases of stage 1, then a select.
  always_comb begin
    s2_walk = seq_walk_step(
      s1_q.walk,
      s1_q.bytes,
      s1_q.fixed,
      s1_q.row_end,
      s1_q.last_row,
      s1_q.x_len,
      s1_q.y_count,
      s1_q.row_next,
      s1_q.plane_after
    );
  end

endmodule
