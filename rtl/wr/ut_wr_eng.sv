// ut_wr_eng: write engine: instances and wiring of the ingress write aligner
// (ut_wr_align, slots 0 to WBUF_IN_SLOTS - 1), the write buffer (ut_wr_buf), the AW and W
// issue (ut_wr_issue, with the AW arbiter ut_sched_wr) and the B tracking (ut_wr_btrack),
// and the busy vector.
// Latency: a slot completed in cycle D is listed in D+1, granted in D+2 (AW register
// loaded), AWVALID in D+3; its first W beat is visible in D+5 (two cycles after AWVALID). The
// descriptor's response is visible in the cycle after the B handshake of its last burst
// (after a null slot reached the head of the channel's B order, one cycle later).
// Handshakes: ingress beat valid/ready (ready from the aligner's and the buffer's flops
// and the beat's channel), plan pop and cut strobes, AW and W valid/ready from flops,
// BREADY a flop high after reset, the response a registered pulse with no ready.
module ut_wr_eng
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_wr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // configuration and channel commands
    input  chan_cfg_t [NUM_CH-1:0] regs_all_cfg,       // lat_class, prio, weight, credits, attr
    input  chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,        // halt, drain
    // ingress port
    input  logic                   ingr_wr_valid,
    input  in_beat_t               ingr_wr_beat,
    output logic                   wr_ingr_ready,
    output logic      [NUM_CH-1:0] wr_ingr_desc,
    // sequencer write burst plans
    input  logic      [NUM_CH-1:0] seq_wr_plan_valid,
    input  wr_cmd_t   [NUM_CH-1:0] seq_wr_plan,
    input  logic      [NUM_CH-1:0] seq_wr_desc,
    output logic      [NUM_CH-1:0] wr_seq_plan_pop,
    output logic      [NUM_CH-1:0] wr_seq_cut,         // registered pulse
    output logic      [NUM_CH-1:0] wr_seq_cut_tag,
    // data port write channels
    output logic                   wr_maw_valid,       // AW, from flops
    input  logic                   maw_ready,
    output axi_ax_t                wr_maw,
    output logic                   wr_mw_valid,        // W, from flops
    input  logic                   mw_ready,
    output axi_w_t                 wr_mw,
    input  logic                   mb_valid,           // B
    output logic                   wr_mb_ready,
    input  axi_b_t                 mb,
    // completion writer
    output logic                   wr_cpl_rsp_valid,   // registered pulse
    output wr_rsp_t                wr_cpl_rsp,
    // status
    output logic      [NUM_CH-1:0] wr_ctl_busy
);

  // ---------------------------------------------------------------- aligner to buffer
  logic                      buf_wal_free;
  logic        [WSLOT_W-1:0] buf_wal_slot;
  logic        [ NUM_CH-1:0] buf_wal_credit;
  logic                      wal_buf_alloc;
  logic        [   CH_W-1:0] wal_buf_alloc_chan;
  logic                      wal_buf_wr_valid;
  wbuf_wr_t                  wal_buf_wr;
  logic                      wal_buf_done_valid;
  wslot_done_t               wal_buf_done;
  logic        [ NUM_CH-1:0] wal_busy;

  ut_wr_align #(
      .SLOT_BASE(WBUF_IN_BASE),
      .SLOTS    (WBUF_IN_SLOTS)
  ) u_align (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_all_cmd       (ctl_all_cmd),
      .src_wal_valid     (ingr_wr_valid),
      .src_wal_beat      (ingr_wr_beat),
      .wal_src_ready     (wr_ingr_ready),
      .wal_src_desc      (wr_ingr_desc),
      .seq_wal_plan_valid(seq_wr_plan_valid),
      .seq_wal_plan      (seq_wr_plan),
      .seq_wal_desc      (seq_wr_desc),
      .wal_seq_pop       (wr_seq_plan_pop),
      .wal_seq_cut       (wr_seq_cut),
      .wal_seq_cut_tag   (wr_seq_cut_tag),
      .buf_wal_free      (buf_wal_free),
      .buf_wal_slot      (buf_wal_slot),
      .buf_wal_credit    (buf_wal_credit),
      .wal_buf_alloc     (wal_buf_alloc),
      .wal_buf_alloc_chan(wal_buf_alloc_chan),
      .wal_buf_wr_valid  (wal_buf_wr_valid),
      .wal_buf_wr        (wal_buf_wr),
      .wal_buf_done_valid(wal_buf_done_valid),
      .wal_buf_done      (wal_buf_done),
      .wal_busy          (wal_busy)
  );

  // ---------------------------------------------------------------- write buffer
  logic        [ NUM_CH-1:0] buf_iss_ready;
  logic        [ NUM_CH-1:0] buf_iss_null;
  logic        [ NUM_CH-1:0] buf_iss_drop;
  logic                      iss_buf_pop;
  logic        [   CH_W-1:0] iss_buf_pop_chan;
  logic        [WSLOT_W-1:0] buf_iss_head_slot;
  wslot_meta_t               buf_iss_head_meta;
  logic                      iss_buf_free_valid;
  logic        [WSLOT_W-1:0] iss_buf_free_slot;
  logic                      iss_buf_wfree_valid;
  logic        [WSLOT_W-1:0] iss_buf_wfree_slot;
  logic                      iss_buf_rd_en;
  logic        [WSLOT_W-1:0] iss_buf_rd_slot;
  logic        [ BEAT_W-1:0] iss_buf_rd_beat;
  logic        [ DATA_W-1:0] buf_iss_rd_data;
  logic        [ NUM_CH-1:0] buf_busy;

  ut_wr_buf u_buf (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_all_cfg       (regs_all_cfg),
      .buf_wal_free       (buf_wal_free),
      .buf_wal_slot       (buf_wal_slot),
      .buf_wal_credit     (buf_wal_credit),
      .wal_buf_alloc      (wal_buf_alloc),
      .wal_buf_alloc_chan (wal_buf_alloc_chan),
      .wal_buf_wr_valid   (wal_buf_wr_valid),
      .wal_buf_wr         (wal_buf_wr),
      .wal_buf_done_valid (wal_buf_done_valid),
      .wal_buf_done       (wal_buf_done),
      .buf_iss_ready      (buf_iss_ready),
      .buf_iss_null       (buf_iss_null),
      .buf_iss_drop       (buf_iss_drop),
      .iss_buf_pop        (iss_buf_pop),
      .iss_buf_pop_chan   (iss_buf_pop_chan),
      .buf_iss_head_slot  (buf_iss_head_slot),
      .buf_iss_head_meta  (buf_iss_head_meta),
      .iss_buf_free_valid (iss_buf_free_valid),
      .iss_buf_free_slot  (iss_buf_free_slot),
      .iss_buf_wfree_valid(iss_buf_wfree_valid),
      .iss_buf_wfree_slot (iss_buf_wfree_slot),
      .iss_buf_rd_en      (iss_buf_rd_en),
      .iss_buf_rd_slot    (iss_buf_rd_slot),
      .iss_buf_rd_beat    (iss_buf_rd_beat),
      .buf_iss_rd_data    (buf_iss_rd_data),
      .buf_busy           (buf_busy)
  );

  // ---------------------------------------------------------------- AW and W issue
  logic        [BT_CNT_W-1:0] bt_iss_free;
  logic        [  BOUT_W-1:0] bt_iss_outst;
  logic                       iss_bt_push_valid;
  wr_bt_push_t                iss_bt_push;

  ut_wr_issue u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_all_cfg       (regs_all_cfg),
      .ctl_all_cmd        (ctl_all_cmd),
      .buf_iss_ready      (buf_iss_ready),
      .buf_iss_null       (buf_iss_null),
      .buf_iss_drop       (buf_iss_drop),
      .iss_buf_pop        (iss_buf_pop),
      .iss_buf_pop_chan   (iss_buf_pop_chan),
      .buf_iss_head_slot  (buf_iss_head_slot),
      .buf_iss_head_meta  (buf_iss_head_meta),
      .iss_buf_free_valid (iss_buf_free_valid),
      .iss_buf_free_slot  (iss_buf_free_slot),
      .iss_buf_wfree_valid(iss_buf_wfree_valid),
      .iss_buf_wfree_slot (iss_buf_wfree_slot),
      .iss_buf_rd_en      (iss_buf_rd_en),
      .iss_buf_rd_slot    (iss_buf_rd_slot),
      .iss_buf_rd_beat    (iss_buf_rd_beat),
      .buf_iss_rd_data    (buf_iss_rd_data),
      .bt_iss_free        (bt_iss_free),
      .bt_iss_outst       (bt_iss_outst),
      .iss_bt_push_valid  (iss_bt_push_valid),
      .iss_bt_push        (iss_bt_push),
      .wr_maw_valid       (wr_maw_valid),
      .maw_ready          (maw_ready),
      .wr_maw             (wr_maw),
      .wr_mw_valid        (wr_mw_valid),
      .mw_ready           (mw_ready),
      .wr_mw              (wr_mw)
  );

  // ---------------------------------------------------------------- B tracking
  logic [NUM_CH-1:0] bt_busy;

  ut_wr_btrack u_btrack (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_all_cmd      (ctl_all_cmd),
      .iss_bt_push_valid(iss_bt_push_valid),
      .iss_bt_push      (iss_bt_push),
      .bt_iss_free      (bt_iss_free),
      .bt_iss_outst     (bt_iss_outst),
      .mb_valid         (mb_valid),
      .wr_mb_ready      (wr_mb_ready),
      .mb               (mb),
      .wr_cpl_rsp_valid (wr_cpl_rsp_valid),
      .wr_cpl_rsp       (wr_cpl_rsp),
      .bt_busy          (bt_busy)
  );

  // ---------------------------------------------------------------- busy
  // A channel's work passes from the aligner (open descriptor, slot, rotator) to the
  // slots it holds in the buffer (allocation to free), to its B-tracking entries (pop to
  // retire) and to the response register; each part rises on or before the edge where the
  // previous one falls, and the AW register and W queue hold only slots with an entry.
  assign wr_ctl_busy = wal_busy | buf_busy | bt_busy;

endmodule
