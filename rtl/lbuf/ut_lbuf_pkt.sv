// ut_lbuf_pkt: egress packet order of the landing buffer.
// Two orders, bulk and latency class: one entry {chan} per packet, pushed in the cycle
// its pkt_first burst is allocated (meta.lat selects the order). Each order is a head
// register with a FIFO (ut_fifo) behind it; a push into an empty order is the head the
// next cycle; a pop removes the head, the next entry is the head the cycle after. Per
// channel and order: entries, and dead entries (while the channel drains every entry of
// it is dead; they are its oldest entries, so a head of a channel with dead entries is
// dead). A dead head, or a head whose channel drains, is hidden from the consumer
// (head_bulk/head_lat valid low, a function of flops) and popped here in the same cycle;
// the consumer pops the others. Dead entries are no work of the channel (pkt_busy).
// sched_head (registered, at most one bit): the bulk head channel h when h has exactly
// one bulk entry, live, and is in the middle of allocating it (from the next-state
// values, so visible the cycle after an allocation or pop).
module ut_lbuf_pkt
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic      [NUM_CH-1:0] chan_drain,
    // allocation
    input  logic                   alloc_valid,
    input  logic      [  CH_W-1:0] alloc_chan,
    input  logic                   alloc_lat,
    input  logic                   alloc_pkt_first,
    input  logic                   alloc_pkt_last,
    // consumer
    output pkt_head_t              head_bulk,
    output pkt_head_t              head_lat,
    input  logic                   pop_bulk,
    input  logic                   pop_lat,
    // status
    output logic      [NUM_CH-1:0] sched_head,
    output logic      [NUM_CH-1:0] pkt_busy,
    output logic      [  SLOT_W:0] order_room,       // next-state room of the fuller order FIFO
    output logic      [NUM_CH-1:0] pkt_dead          // the channel has dead entries (checker only)
);

  // LBUF_SLOTS entries hold every live entry behind the head; the scheduler sees the room
  // of LBUF_SLOTS (order_room), and HEAD_RESERVE entries more cover the head packet's
  // grants, which the scheduler may make without that room (they push no entry, see below).
  localparam int FIFO_DEPTH = PKT_DEPTH - 1 + HEAD_RESERVE;
  localparam int FIFO_LVL_W = $clog2(FIFO_DEPTH + 1);
  localparam int ROOM_W = SLOT_W + 1;
  localparam logic [PKT_CNT_W-1:0] ONE_ENTRY = PKT_CNT_W'(1);

  // ---------------------------------------------------------------- orders
  logic [ORDERS-1:0]             push_o;
  logic [ORDERS-1:0]             pop_o;
  logic [ORDERS-1:0]             head_valid_q;
  logic [ORDERS-1:0][  CH_W-1:0] head_chan_q;
  logic [ORDERS-1:0]             head_valid_d;
  logic [ORDERS-1:0][  CH_W-1:0] head_chan_d;
  logic [ORDERS-1:0]             fifo_wr_ready;
  logic [ORDERS-1:0]             fifo_wr_valid;
  logic [ORDERS-1:0]             pop_req;  // the consumer pops the head
  logic [ORDERS-1:0]             head_dead;  // the head is dead or its channel drains

  // dead or draining, per channel and order: from flops (defined with the counts below)
  logic [NUM_CH-1:0][ORDERS-1:0] chan_skip;

  assign push_o[ORDER_BULK]  = alloc_valid && alloc_pkt_first && !alloc_lat;
  assign push_o[ORDER_LAT]   = alloc_valid && alloc_pkt_first && alloc_lat;
  assign pop_req[ORDER_BULK] = pop_bulk;
  assign pop_req[ORDER_LAT]  = pop_lat;

  // A dead head leaves by itself; a consumer pop of the same head in this cycle (the
  // drop of a current packet in the first cycle of its channel's drain) is the same pop.
  always_comb begin
    for (int o = 0; o < ORDERS; o++) begin
      head_dead[o] = chan_skip[head_chan_q[o]][o];
      pop_o[o]     = head_valid_q[o] && (pop_req[o] || head_dead[o]);
    end
  end

  logic [ORDERS-1:0][ROOM_W-1:0] room_o;

  for (genvar o = 0; o < ORDERS; o++) begin : g_order
    logic                  head_free;  // the head register takes an entry this cycle
    logic                  fifo_rd_valid;
    logic                  fifo_rd_ready;
    logic [      CH_W-1:0] fifo_rd_data;
    logic [FIFO_LVL_W-1:0] fifo_level;
    logic [FIFO_LVL_W-1:0] level_d;

    // The FIFO holds the entries behind the head, oldest first; a push goes straight to
    // the head register only when the FIFO is empty and the head is free.
    always_comb begin
      head_free        = !head_valid_q[o] || pop_o[o];
      fifo_rd_ready    = head_free;
      fifo_wr_valid[o] = push_o[o] && !(head_free && !fifo_rd_valid);
      head_valid_d[o]  = head_valid_q[o];
      head_chan_d[o]   = head_chan_q[o];
      if (head_free) begin
        head_valid_d[o] = fifo_rd_valid || push_o[o];
        head_chan_d[o]  = fifo_rd_valid ? fifo_rd_data : alloc_chan;
      end
    end

    ut_fifo #(
        .WIDTH(CH_W),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk     (clk),
        .rst_n   (rst_n),
        .flush   (1'b0),
        .wr_valid(fifo_wr_valid[o]),
        .wr_ready(fifo_wr_ready[o]),
        .wr_data (alloc_chan),
        .rd_valid(fifo_rd_valid),
        .rd_ready(fifo_rd_ready),
        .rd_data (fifo_rd_data),
        .level   (fifo_level)
    );

    // Room of the order as the scheduler may use it: LBUF_SLOTS less the entries behind
    // the head after this cycle (0 when the HEAD_RESERVE entries are in use).
    always_comb begin
      level_d = fifo_level + FIFO_LVL_W'(fifo_wr_valid[o]) -
                FIFO_LVL_W'(fifo_rd_valid && fifo_rd_ready);
      room_o[o] = (int'(level_d) >= LBUF_SLOTS) ? '0 : ROOM_W'(LBUF_SLOTS) - ROOM_W'(level_d);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q[o] <= 1'b0;
        head_chan_q[o]  <= '0;
      end else begin
        head_valid_q[o] <= head_valid_d[o];
        head_chan_q[o]  <= head_chan_d[o];
      end
    end
  end

  assign head_bulk.valid = head_valid_q[ORDER_BULK] && !head_dead[ORDER_BULK];
  assign head_bulk.chan = head_chan_q[ORDER_BULK];
  assign head_lat.valid = head_valid_q[ORDER_LAT] && !head_dead[ORDER_LAT];
  assign head_lat.chan = head_chan_q[ORDER_LAT];

  // Dead entries hold no slot, so the slots alone no longer bound the entries: the
  // scheduler also sees the order room. Without dead entries every entry behind a head
  // holds a slot, the room is at least the free slots and changes nothing.
  assign order_room = (room_o[ORDER_BULK] < room_o[ORDER_LAT]) ? room_o[ORDER_BULK] :
                                                                 room_o[ORDER_LAT];

  // The FIFOs cannot fill (see FIFO_DEPTH); the checker asserts it.
  // verilator lint_off UNUSEDSIGNAL
  logic [ORDERS-1:0] unused_fifo_wr_ready;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_fifo_wr_ready = fifo_wr_ready;

  // ---------------------------------------------------------------- per-channel state
  // While c drains, every entry of c is dead (the count takes the entry count); after
  // the drain the dead count falls as the dead entries reach the head and leave. A
  // channel that starts again pushes live entries behind its dead ones.
  logic [NUM_CH-1:0][ORDERS-1:0][PKT_CNT_W-1:0] cnt_q;  // entries per order
  logic [NUM_CH-1:0][ORDERS-1:0][PKT_CNT_W-1:0] dead_q;  // dead entries per order
  logic [NUM_CH-1:0]                            open_q;  // pkt_first seen, pkt_last not
  logic [NUM_CH-1:0]                            sched_head_d;
  logic [NUM_CH-1:0]                            sched_head_q;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    logic                             alloc_c;
    logic [ORDERS-1:0][PKT_CNT_W-1:0] cnt_d;
    logic [ORDERS-1:0][PKT_CNT_W-1:0] dead_d;
    logic                             open_d;

    assign alloc_c = alloc_valid && (alloc_chan == CH_W'(c));

    always_comb begin
      for (int o = 0; o < ORDERS; o++) begin
        logic inc;
        logic dec;
        inc = push_o[o] && (alloc_chan == CH_W'(c));
        dec = pop_o[o] && (head_chan_q[o] == CH_W'(c));
        cnt_d[o] = cnt_q[c][o] + PKT_CNT_W'(inc) - PKT_CNT_W'(dec);
        // with dead entries the head of c is one of them: a pop of it removes a dead one
        dead_d[o] = chan_drain[c] ? cnt_d[o] :
                    dead_q[c][o] - PKT_CNT_W'(dec && (dead_q[c][o] != '0));
      end
    end

    // A draining channel is not in the middle of a packet.
    always_comb begin
      open_d = open_q[c];
      if (chan_drain[c] || (alloc_c && alloc_pkt_last)) begin
        open_d = 1'b0;
      end else if (alloc_c && alloc_pkt_first) begin
        open_d = 1'b1;
      end
    end

    assign sched_head_d[c] = head_valid_d[ORDER_BULK] &&
                             (head_chan_d[ORDER_BULK] == CH_W'(c)) &&
                             (cnt_d[ORDER_BULK] == ONE_ENTRY) && (dead_d[ORDER_BULK] == '0) &&
                             open_d;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_q[c]  <= '0;
        dead_q[c] <= '0;
        open_q[c] <= 1'b0;
      end else begin
        cnt_q[c]  <= cnt_d;
        dead_q[c] <= dead_d;
        open_q[c] <= open_d;
      end
    end

    always_comb begin
      for (int o = 0; o < ORDERS; o++) begin
        chan_skip[c][o] = chan_drain[c] || (dead_q[c][o] != '0);
      end
    end

    // Dead entries are not work of the channel.
    assign pkt_busy[c] = (cnt_q[c][ORDER_BULK] != dead_q[c][ORDER_BULK]) ||
                         (cnt_q[c][ORDER_LAT] != dead_q[c][ORDER_LAT]);
    assign pkt_dead[c] = (dead_q[c][ORDER_BULK] != '0) || (dead_q[c][ORDER_LAT] != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_head_q <= '0;
    end else begin
      sched_head_q <= sched_head_d;
    end
  end

  assign sched_head = sched_head_q;

endmodule
