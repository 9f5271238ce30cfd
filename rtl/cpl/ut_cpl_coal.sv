// ut_cpl_coal: B tracking, completion counts, interrupt coalescing and MSI requests of
// ut_cpl. Every write (record or MSI) enters the tracking queue at issue, in issue order;
// B responses (one ID, so in order) are queued and BREADY is high whenever out of reset.
// One tracked write per cycle is retired once its burst's B is in: a record gives a
// registered record event, adds one to the channel's completion count and, with the IRQ
// flag, to its coalescing count. When that count reaches COAL_COUNT (0 acts as 1) or the
// coalescing timer expires (COAL_TIMER cycles after the first pending record; 0 = off),
// the channel's interrupt status is set (IRQ_EN) and an MSI is requested (MSI_EN), which the
// writer therefore issues only after the B of every record it covers; the count restarts.
// A B other than OKAY sets global error bit 0 (record) or 1 (MSI), one cycle later.
module ut_cpl_coal
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_cpl_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    // configuration and control
    input  chan_cfg_t  [       NUM_CH-1:0]             regs_all_cfg,
    input  logic       [       NUM_CH-1:0]             ring_reset,
    // tracked writes from the record writer
    input  logic                                       wrt_coal_trk_valid,
    input  cpl_trk_t                                   wrt_coal_trk,
    output logic       [CPL_TRK_LVL_W-1:0]             coal_wrt_trk_level,
    // MSI requests
    output logic       [       NUM_CH-1:0]             coal_wrt_msi_req,
    input  logic       [       NUM_CH-1:0]             wrt_coal_msi_take,
    // descriptor port write response
    input  logic                                       db_valid,
    output logic                                       cpl_db_ready,
    input  axi_b_t                                     db,
    // status and events
    output logic       [       NUM_CH-1:0][PIDX_W-1:0] cpl_regs_cpl_idx,
    output logic                                       cpl_regs_rec_valid,
    output cpl_event_t                                 cpl_regs_rec,
    output logic       [       NUM_CH-1:0]             cpl_regs_irq_set,
    output logic       [              1:0]             cpl_regs_gerr_set,
    output logic       [       NUM_CH-1:0]             coal_busy
);

  // ---------------------------------------------------------------- constants
  localparam int TRK_W = $bits(cpl_trk_t);
  localparam int TLW = CPL_TRK_LVL_W;
  localparam int COAL_W = 8;  // width of COAL_COUNT
  localparam int GERR_REC = 0;
  localparam int GERR_MSI = 1;

  // ---------------------------------------------------------------- BREADY
  logic b_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  assign cpl_db_ready = b_ready_q;

  // ---------------------------------------------------------------- queues
  // Every tracked burst has at least one entry, so the B queue never holds more responses
  // than the tracking queue holds entries.
  logic                 trk_wr_ready;
  logic                 trk_rd_valid;
  logic     [TRK_W-1:0] trk_rd_data;
  cpl_trk_t             trk_head;
  logic                 bq_wr_ready;
  logic                 bq_rd_valid;
  logic     [      1:0] bq_rd_data;
  logic     [  TLW-1:0] bq_level;
  logic                 b_fire;
  logic                 retire;
  logic                 b_pop;

  assign b_fire = db_valid && cpl_db_ready;
  assign retire = trk_rd_valid && bq_rd_valid;
  assign b_pop  = retire && trk_head.last;

  ut_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(CPL_TRK_DEPTH)
  ) u_trk (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (1'b0),
      .wr_valid(wrt_coal_trk_valid),
      .wr_ready(trk_wr_ready),
      .wr_data (wrt_coal_trk),
      .rd_valid(trk_rd_valid),
      .rd_ready(retire),
      .rd_data (trk_rd_data),
      .level   (coal_wrt_trk_level)
  );

  assign trk_head = cpl_trk_t'(trk_rd_data);

  ut_fifo #(
      .WIDTH(2),
      .DEPTH(CPL_TRK_DEPTH)
  ) u_bq (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (1'b0),
      .wr_valid(b_fire),
      .wr_ready(bq_wr_ready),
      .wr_data (db.resp),
      .rd_valid(bq_rd_valid),
      .rd_ready(b_pop),
      .rd_data (bq_rd_data),
      .level   (bq_level)
  );

  // ---------------------------------------------------------------- retire events
  logic             rec_valid_q;
  cpl_event_t       rec_q;
  logic       [1:0] gerr_q;
  logic             b_bad;

  assign b_bad = (bq_rd_data != AXI_RESP_OKAY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      gerr_q      <= '0;
    end else begin
      rec_valid_q      <= retire && !trk_head.msi;
      gerr_q[GERR_REC] <= b_pop && b_bad && !trk_head.msi;
      gerr_q[GERR_MSI] <= b_pop && b_bad && trk_head.msi;
    end
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      rec_q.chan  <= trk_head.chan;
      rec_q.bytes <= trk_head.bytes;
    end
  end

  assign cpl_regs_rec_valid = rec_valid_q;
  assign cpl_regs_rec       = rec_q;
  assign cpl_regs_gerr_set  = gerr_q;

  // ---------------------------------------------------------------- per channel
  logic [NUM_CH-1:0] irq_set_q;
  logic [NUM_CH-1:0] msi_pend_q;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    localparam logic [CH_W-1:0] CH_ID = CH_W'(c);

    logic [ PIDX_W-1:0] idx_q;  // records of the channel whose B returned
    logic [ COAL_W-1:0] cnt_q;  // IRQ-flagged records not yet signalled
    logic [TIMER_W-1:0] tmr_q;  // cycles since the first of them
    logic [    TLW-1:0] out_q;  // tracked writes of the channel
    logic               hit;
    logic               hit_irq;
    logic [ COAL_W-1:0] thr;
    logic [   COAL_W:0] cnt_sum;
    logic               fire_cnt;
    logic               fire_tmr;
    logic               fire;
    logic               push_hit;

    assign hit = retire && (trk_head.chan == CH_ID) && !trk_head.msi;
    assign hit_irq = hit && trk_head.irq;
    assign push_hit = wrt_coal_trk_valid && (wrt_coal_trk.chan == CH_ID);
    assign thr = (regs_all_cfg[c].coal_count == '0) ? COAL_W'(1) : regs_all_cfg[c].coal_count;
    assign cnt_sum = {1'b0, cnt_q} + (COAL_W + 1)'(hit_irq);
    assign fire_cnt = (cnt_sum >= {1'b0, thr});
    assign fire_tmr = (cnt_q != '0) && (regs_all_cfg[c].coal_timer != '0)
                   && (tmr_q >= regs_all_cfg[c].coal_timer);
    assign fire = fire_cnt || fire_tmr;

    logic [ PIDX_W-1:0] idx_d;
    logic [ COAL_W-1:0] cnt_d;
    logic [TIMER_W-1:0] tmr_d;
    logic               msi_pend_d;
    logic [    TLW-1:0] out_d;

    always_comb begin
      idx_d = idx_q + PIDX_W'(hit);
      if (ring_reset[c]) idx_d = '0;
    end

    // Coalescing count and timer; the record counted in the firing cycle is covered.
    always_comb begin
      cnt_d = cnt_sum[COAL_W-1:0];
      tmr_d = tmr_q;
      if (cnt_q != '0) begin
        if (tmr_q != '1) tmr_d = tmr_q + 1'b1;
      end else if (hit_irq) begin
        tmr_d = TIMER_W'(1);
      end
      if (ring_reset[c] || fire) begin
        cnt_d = '0;
        tmr_d = '0;
      end
    end

    // One MSI pending per channel: a further interrupt before it is taken is covered by
    // it, as the MSI leaves after the B of both.
    always_comb begin
      msi_pend_d = msi_pend_q[c] || (fire && regs_all_cfg[c].msi_en);
      if (ring_reset[c] || wrt_coal_msi_take[c]) msi_pend_d = 1'b0;
    end

    assign out_d = out_q + TLW'(push_hit) - TLW'(retire && (trk_head.chan == CH_ID));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idx_q         <= '0;
        cnt_q         <= '0;
        tmr_q         <= '0;
        out_q         <= '0;
        irq_set_q[c]  <= 1'b0;
        msi_pend_q[c] <= 1'b0;
      end else begin
        idx_q         <= idx_d;
        cnt_q         <= cnt_d;
        tmr_q         <= tmr_d;
        out_q         <= out_d;
        irq_set_q[c]  <= fire && regs_all_cfg[c].irq_en && !ring_reset[c];
        msi_pend_q[c] <= msi_pend_d;
      end
    end

    assign cpl_regs_cpl_idx[c] = idx_q;
    assign coal_busy[c]        = (out_q != '0) || msi_pend_q[c];
  end

  assign cpl_regs_irq_set = irq_set_q;
  assign coal_wrt_msi_req = msi_pend_q;

endmodule
