// ut_lbuf_pkt: egress packet order of the landing buffer.
// Two orders, bulk and latency class: one entry {chan} per packet, pushed in the cycle
// its pkt_first burst is allocated (meta.lat selects the order). Each order is a head
// register (head_bulk, head_lat: registered) with a FIFO (ut_fifo) behind it; a push
// into an empty order is visible as the head the next cycle. A pop removes the head;
// the next entry is the head the cycle after. Per channel: entries in each order, and
// whether the channel is between a pkt_first and its pkt_last allocation.
// sched_head (registered, at most one bit): the bulk head channel h when h has exactly
// one bulk entry and is in the middle of allocating it; it includes this cycle's
// allocations and pops, so it is visible the cycle after them.
module ut_lbuf_pkt
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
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
    output logic      [NUM_CH-1:0] pkt_busy
);

  localparam int FIFO_DEPTH = PKT_DEPTH - 1;
  localparam int FIFO_LVL_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [PKT_CNT_W-1:0] ONE_ENTRY = PKT_CNT_W'(1);

  // ---------------------------------------------------------------- orders
  logic [ORDERS-1:0]           push_o;
  logic [ORDERS-1:0]           pop_o;
  logic [ORDERS-1:0]           head_valid_q;
  logic [ORDERS-1:0][CH_W-1:0] head_chan_q;
  logic [ORDERS-1:0]           head_valid_d;
  logic [ORDERS-1:0][CH_W-1:0] head_chan_d;
  logic [ORDERS-1:0]           fifo_wr_ready;
  logic [ORDERS-1:0]           fifo_wr_valid;

  assign push_o[ORDER_BULK] = alloc_valid && alloc_pkt_first && !alloc_lat;
  assign push_o[ORDER_LAT]  = alloc_valid && alloc_pkt_first && alloc_lat;
  assign pop_o[ORDER_BULK]  = pop_bulk && head_valid_q[ORDER_BULK];
  assign pop_o[ORDER_LAT]   = pop_lat && head_valid_q[ORDER_LAT];

  for (genvar o = 0; o < ORDERS; o++) begin : g_order
    logic                  head_free;  // the head register takes an entry this cycle
    logic                  fifo_rd_valid;
    logic                  fifo_rd_ready;
    logic [      CH_W-1:0] fifo_rd_data;
    // The FIFO level is not needed: the per-channel counts cover the busy vector.
    // verilator lint_off UNUSEDSIGNAL
    logic [FIFO_LVL_W-1:0] fifo_level;
    // verilator lint_on UNUSEDSIGNAL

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

  assign head_bulk.valid = head_valid_q[ORDER_BULK];
  assign head_bulk.chan  = head_chan_q[ORDER_BULK];
  assign head_lat.valid  = head_valid_q[ORDER_LAT];
  assign head_lat.chan   = head_chan_q[ORDER_LAT];

  // The FIFOs cannot fill (see PKT_DEPTH); the checker asserts it.
  // verilator lint_off UNUSEDSIGNAL
  logic [ORDERS-1:0] unused_fifo_wr_ready;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_fifo_wr_ready = fifo_wr_ready;

  // ---------------------------------------------------------------- per-channel state
  logic [NUM_CH-1:0][ORDERS-1:0][PKT_CNT_W-1:0] cnt_q;  // entries per order
  logic [NUM_CH-1:0]                            open_q;  // pkt_first seen, pkt_last not
  logic [NUM_CH-1:0]                            sched_head_d;
  logic [NUM_CH-1:0]                            sched_head_q;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    logic                             alloc_c;
    logic [ORDERS-1:0][PKT_CNT_W-1:0] cnt_d;
    logic                             open_d;

    assign alloc_c = alloc_valid && (alloc_chan == CH_W'(c));

    always_comb begin
      for (int o = 0; o < ORDERS; o++) begin
        logic inc;
        logic dec;
        inc      = push_o[o] && (alloc_chan == CH_W'(c));
        dec      = pop_o[o] && (head_chan_q[o] == CH_W'(c));
        cnt_d[o] = cnt_q[c][o] + PKT_CNT_W'(inc) - PKT_CNT_W'(dec);
      end
    end

    always_comb begin
      open_d = open_q[c];
      if (alloc_c && alloc_pkt_last) begin
        open_d = 1'b0;
      end else if (alloc_c && alloc_pkt_first) begin
        open_d = 1'b1;
      end
    end

    assign sched_head_d[c] = head_valid_d[ORDER_BULK] &&
                             (head_chan_d[ORDER_BULK] == CH_W'(c)) &&
                             (cnt_d[ORDER_BULK] == ONE_ENTRY) && open_d;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_q[c]  <= '0;
        open_q[c] <= 1'b0;
      end else begin
        cnt_q[c]  <= cnt_d;
        open_q[c] <= open_d;
      end
    end

    assign pkt_busy[c] = (cnt_q[c][ORDER_BULK] != '0) || (cnt_q[c][ORDER_LAT] != '0);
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
