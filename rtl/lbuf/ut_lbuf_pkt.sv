// ut_lbuf_pkt: packet orders of the landing buffer.
// Four orders: egress bulk and latency class, copy bulk and latency class (every copy
// descriptor is its own packet). One entry {chan} per packet, pushed in the cycle its
// pkt_first burst is allocated (meta.copy selects the consumer, meta.lat the order). Each
// order is a head register with a FIFO (ut_fifo) behind it; a push into an empty order is
// the head the next cycle; a pop removes the head, the next entry is the head the cycle
// after. Per channel and order: entries and dead entries (while the channel drains every
// entry of it is dead; they are its oldest entries). A dead head, or one whose channel
// drains, is hidden from its consumer (valid low, from flops) and popped here in the same
// cycle; the consumers pop the others. Dead entries are no work of the channel (pkt_busy).
// Head marks (registered from the next-state values, at most one bit each): sched_head /
// sched_lat_head name the egress bulk / latency head channel h while h has one live entry
// there and is allocating it (sched_lat_head also, with its order empty, the channel of its
// last push); sched_cp_head, one mark for both copy orders, the same for a copy head, kept
// by its holder until its last burst; a free mark goes to the eligible head of the copy
// order that did not take it last first (latency copy order first after reset). Each copy
// order has its own consumer (bulk and latency copy lane); no head is hidden for the mark.
// room_eg / room_cp: next-state room of the fuller egress and copy order.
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
    input  logic                   alloc_copy,
    input  logic                   alloc_pkt_first,
    input  logic                   alloc_pkt_last,
    // egress consumer
    output pkt_head_t              head_bulk,
    output pkt_head_t              head_lat,
    input  logic                   pop_bulk,
    input  logic                   pop_lat,
    // copy lanes: the bulk copy order (bulk lane), the latency copy order (latency lane)
    output pkt_head_t              head_cp,
    output pkt_head_t              head_cp_lat,
    input  logic                   pop_cp,
    input  logic                   pop_cp_lat,
    // status
    output logic      [NUM_CH-1:0] sched_head,
    output logic      [NUM_CH-1:0] sched_lat_head,   // latency order head (or next head)
    output logic      [NUM_CH-1:0] sched_cp_head,    // copy orders' head (one for both)
    output logic      [NUM_CH-1:0] pkt_busy,
    output logic      [  SLOT_W:0] room_eg,          // next-state room of the fuller egress FIFO
    output logic      [  SLOT_W:0] room_cp,          // next-state room of the fuller copy FIFO
    output logic      [NUM_CH-1:0] pkt_dead          // the channel has dead entries (checker only)
);

  // LBUF_SLOTS entries hold every live entry behind the head; the scheduler sees the room
  // of LBUF_SLOTS (room_eg, room_cp), and HEAD_RESERVE entries more cover the head packet's
  // grants, which the scheduler may make without that room (they push no entry, see below).
  // The same holds for the copy order and its head packet.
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

  assign push_o[ORDER_BULK]    = alloc_valid && alloc_pkt_first && !alloc_copy && !alloc_lat;
  assign push_o[ORDER_LAT]     = alloc_valid && alloc_pkt_first && !alloc_copy && alloc_lat;
  assign push_o[ORDER_CP]      = alloc_valid && alloc_pkt_first && alloc_copy && !alloc_lat;
  assign push_o[ORDER_CP_LAT]  = alloc_valid && alloc_pkt_first && alloc_copy && alloc_lat;
  assign pop_req[ORDER_BULK]   = pop_bulk;
  assign pop_req[ORDER_LAT]    = pop_lat;
  assign pop_req[ORDER_CP]     = pop_cp;
  assign pop_req[ORDER_CP_LAT] = pop_cp_lat;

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
  assign head_cp.valid = head_valid_q[ORDER_CP] && !head_dead[ORDER_CP];
  assign head_cp.chan = head_chan_q[ORDER_CP];

  // Dead entries hold no slot, so the slots alone no longer bound the entries: the
  // scheduler also sees the order rooms. Without dead entries every entry behind a head
  // holds a slot, the room is at least the free slots and changes nothing.
  assign room_eg = (room_o[ORDER_BULK] < room_o[ORDER_LAT]) ? room_o[ORDER_BULK] :
                                                              room_o[ORDER_LAT];
  assign room_cp = (room_o[ORDER_CP] < room_o[ORDER_CP_LAT]) ? room_o[ORDER_CP] :
                                                               room_o[ORDER_CP_LAT];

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
  logic [NUM_CH-1:0]                            sched_cp_head_d;
  logic [NUM_CH-1:0]                            cp_elig_d;  // bulk copy head may be marked
  logic [NUM_CH-1:0]                            cp_lat_elig_d;  // latency copy head may be
  logic [NUM_CH-1:0]                            cp_keep_d;  // the holder keeps the mark
  logic [NUM_CH-1:0]                            sched_cp_head_q;
  logic [NUM_CH-1:0]                            sched_lat_head_d;
  logic [NUM_CH-1:0]                            sched_lat_head_q;

  // Channel of the last push into the latency order, while that channel has pushed no other
  // packet since and has not drained: with the order empty, its next packet (a pkt_first
  // burst, as the channel is not in a packet) becomes the head of the latency order at its
  // allocation. So a lone latency-class channel is marked before its first burst, and a
  // packet of one burst can take the last reserve slot.
  logic                                         lat_last_valid_q;
  logic                                         lat_last_valid_d;
  logic [  CH_W-1:0]                            lat_last_chan_q;
  logic [  CH_W-1:0]                            lat_last_chan_d;

  always_comb begin
    lat_last_valid_d = lat_last_valid_q;
    lat_last_chan_d  = lat_last_chan_q;
    if (push_o[ORDER_LAT]) begin
      lat_last_valid_d = 1'b1;
      lat_last_chan_d  = alloc_chan;
    end else if ((push_o[ORDER_BULK] || push_o[ORDER_CP] || push_o[ORDER_CP_LAT]) &&
                 (alloc_chan == lat_last_chan_q)) begin
      lat_last_valid_d = 1'b0;
    end
    if (chan_drain[lat_last_chan_d]) lat_last_valid_d = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_last_valid_q <= 1'b0;
      lat_last_chan_q  <= '0;
    end else begin
      lat_last_valid_q <= lat_last_valid_d;
      lat_last_chan_q  <= lat_last_chan_d;
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    logic                             alloc_c;
    logic [ORDERS-1:0][PKT_CNT_W-1:0] cnt_d;
    logic [ORDERS-1:0][PKT_CNT_W-1:0] dead_d;
    logic                             open_d;
    logic [ORDERS-1:0]                sole_d;  // c's only entry in order o is its live head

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

    // A draining channel is not in the middle of a packet. A channel has one direction
    // while it runs, so one flag serves the egress and the copy orders.
    always_comb begin
      open_d = open_q[c];
      if (chan_drain[c] || (alloc_c && alloc_pkt_last)) begin
        open_d = 1'b0;
      end else if (alloc_c && alloc_pkt_first) begin
        open_d = 1'b1;
      end
    end

    // In each order: c is the head, its only entry there is that live head, and c is
    // between a pkt_first and its pkt_last allocation.
    always_comb begin
      for (int o = 0; o < ORDERS; o++) begin
        sole_d[o] = head_valid_d[o] && (head_chan_d[o] == CH_W'(c)) &&
                    (cnt_d[o] == ONE_ENTRY) && (dead_d[o] == '0) && open_d;
      end
    end

    assign sched_head_d[c] = sole_d[ORDER_BULK];

    // The latency order: as the bulk order, or, with the order empty, its last pusher.
    assign sched_lat_head_d[c] = sole_d[ORDER_LAT] ||
                                 (!head_valid_d[ORDER_LAT] && lat_last_valid_d &&
                                  (lat_last_chan_d == CH_W'(c)));

    // A copy head that may hold the copy mark, in each copy order.
    assign cp_elig_d[c] = sole_d[ORDER_CP];
    assign cp_lat_elig_d[c] = sole_d[ORDER_CP_LAT];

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
    always_comb begin
      pkt_busy[c] = 1'b0;
      pkt_dead[c] = 1'b0;
      for (int o = 0; o < ORDERS; o++) begin
        pkt_busy[c] = pkt_busy[c] || (cnt_q[c][o] != dead_q[c][o]);
        pkt_dead[c] = pkt_dead[c] || (dead_q[c][o] != '0);
      end
    end
  end

  // One copy mark for both copy orders: the holder keeps it until its last burst (or its
  // drain), so a mark never moves away from a burst granted on it; a free mark goes to the
  // eligible head of the order that did not take it last first (cp_last_lat_q), so a lane in
  // a packet that needs the copy pool's last slots gets the mark after at most one
  // descriptor of the other lane. Each vector has at most one bit (the head channel of its
  // order), so the result has at most one bit.
  logic cp_last_lat_q;  // the last mark taken went to the latency copy order
  logic cp_last_lat_d;

  always_comb begin
    cp_keep_d     = sched_cp_head_q & (cp_elig_d | cp_lat_elig_d);
    cp_last_lat_d = cp_last_lat_q;
    if (cp_keep_d != '0) begin
      sched_cp_head_d = cp_keep_d;
    end else if ((cp_lat_elig_d != '0) && (!cp_last_lat_q || (cp_elig_d == '0))) begin
      sched_cp_head_d = cp_lat_elig_d;
      cp_last_lat_d   = 1'b1;
    end else begin
      sched_cp_head_d = cp_elig_d;
      if (cp_elig_d != '0) cp_last_lat_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_last_lat_q <= 1'b0;
    end else begin
      cp_last_lat_q <= cp_last_lat_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_head_q     <= '0;
      sched_lat_head_q <= '0;
      sched_cp_head_q  <= '0;
    end else begin
      sched_head_q     <= sched_head_d;
      sched_lat_head_q <= sched_lat_head_d;
      sched_cp_head_q  <= sched_cp_head_d;
    end
  end

  assign sched_head        = sched_head_q;
  assign sched_lat_head    = sched_lat_head_q;
  assign sched_cp_head     = sched_cp_head_q;

  // The latency copy order has its own consumer (the latency copy lane): its head is shown
  // like every other, whoever holds the copy mark.
  assign head_cp_lat.valid = head_valid_q[ORDER_CP_LAT] && !head_dead[ORDER_CP_LAT];
  assign head_cp_lat.chan  = head_chan_q[ORDER_CP_LAT];

endmodule
