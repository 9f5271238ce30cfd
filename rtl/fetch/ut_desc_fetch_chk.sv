// ut_desc_fetch_chk: assertions of the descriptor fetcher, bound to ut_desc_fetch.
// Descriptor-port AR: valid held until ready with a stable payload, whole descriptors of
// one channel in an INCR burst of 1 to PREFETCH descriptors, never across 4 KB or the
// ring end; R: RREADY high out of reset, every beat for a fetch in flight of its ID, and
// per ID the bursts in issue order with RLAST on beat ARLEN + 1 (bursts of different IDs
// may interleave beat by beat); fetches in flight never above FETCH_INFLIGHT, the last one
// only for latency-class channels, never above PREFETCH for one channel; prefetch
// occupancy (stored and reserved) never above PREFETCH; offers only for a channel that
// was ready when the offer was loaded; accepted descriptors of a channel in ring order;
// descriptor read error codes. The counts of fetches in flight and the burst lengths per
// ID are recomputed here from the port handshakes.
module ut_desc_fetch_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input chan_cfg_t  [NUM_CH-1:0]            regs_all_cfg,
    input chan_cmd_t  [NUM_CH-1:0]            ctl_all_cmd,
    input logic                               fetch_dar_valid,
    input logic                               dar_ready,
    input axi_ax_t                            fetch_dar,
    input logic                               dr_valid,
    input logic                               fetch_dr_ready,
    input axi_dr_t                            dr,
    input logic                               fetch_seq_valid,
    input desc_t                              fetch_seq_desc,
    input logic       [NUM_CH-1:0]            seq_fetch_ready,
    input logic                               fetch_all_err_valid,
    input err_event_t                         fetch_all_err,
    // design internals
    input logic       [INFL_W-1:0]            walk_inflight,
    input logic       [NUM_CH-1:0][OCC_W-1:0] walk_res,
    input logic       [NUM_CH-1:0][OCC_W-1:0] store_cnt
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int PAGE_BYTES = 4096;
  localparam int OUT_W = 8;  // width of the reference counts

  // ---------------------------------------------------------------- reference counts
  logic                         ar_hs;
  logic                         r_hs;
  logic                         r_last_hs;
  logic [NUM_CH-1:0][OUT_W-1:0] out_cnt_q;  // issued fetches of c not yet complete
  logic [ OUT_W-1:0]            out_total;
  logic                         alive_q;  // first cycle after reset passed
  logic [NUM_CH-1:0]            ready_q;  // seq_fetch_ready of the previous cycle

  assign ar_hs     = fetch_dar_valid && dar_ready;
  assign r_hs      = dr_valid && fetch_dr_ready;
  assign r_last_hs = r_hs && dr.last;

  always_comb begin
    out_total = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      out_total = out_total + out_cnt_q[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cnt_q <= '0;
      alive_q   <= 1'b0;
      ready_q   <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        out_cnt_q[c] <= out_cnt_q[c]
                      + OUT_W'(ar_hs && (fetch_dar.id == AXI_ID_W'(c)))
                      - OUT_W'(r_last_hs && (dr.id == AXI_ID_W'(c)));
      end
      alive_q <= 1'b1;
      ready_q <= seq_fetch_ready;
    end
  end

  // ---------------------------------------------------------------- AR channel
  logic   [AXI_ID_W-1:0] ar_chan;
  int                    ar_beats;
  int                    ar_descs;
  longint                ar_page_end;
  longint                ar_slot;
  longint                ar_entries;

  always_comb begin
    ar_chan = fetch_dar.id;
    ar_beats = int'(fetch_dar.len) + 1;
    ar_descs = ar_beats / DESC_BEATS;
    ar_page_end = longint'(fetch_dar.addr[11:0]) + longint'(ar_beats * DESC_STRB_W);
    ar_slot     = (longint'(fetch_dar.addr)
                   - longint'(regs_all_cfg[ar_chan[CH_W-1:0]].ring_base)) / longint'(DESC_BYTES);
    ar_entries = longint'(1) << ring_log(regs_all_cfg[ar_chan[CH_W-1:0]].ring_size_log2);
  end

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_dar_valid && !dar_ready |=> fetch_dar_valid)
  else $error("descriptor AR valid dropped before ready");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_dar_valid && !dar_ready |=> $stable(
      fetch_dar
  ))
  else $error("descriptor AR payload changed while waiting for ready");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_dar_valid |-> (32'(ar_chan) < NUM_CH) && (ar_beats % DESC_BEATS == 0)
                        && (ar_descs >= 1) && (ar_descs <= PREFETCH)
                        && (fetch_dar.size == AXI_SIZE_DESC)
                        && (fetch_dar.burst == AXI_BURST_INCR) && !fetch_dar.lock)
  else $error("descriptor AR is not 1 to PREFETCH whole descriptors of one channel");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_dar_valid |-> (ar_page_end <= longint'(PAGE_BYTES)))
  else $error("descriptor fetch crosses a 4 KB boundary");

  a_ar_ring_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_dar_valid |-> (ar_slot >= 0) && (ar_slot + longint'(ar_descs) <= ar_entries)
                        && ((longint'(fetch_dar.addr)
                             - longint'(regs_all_cfg[ar_chan[CH_W-1:0]].ring_base))
                            % longint'(DESC_BYTES) == 0))
  else $error("descriptor fetch outside the ring or across the ring end");

  // ---------------------------------------------------------------- R channel
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) alive_q |-> fetch_dr_ready)
  else $error("descriptor port RREADY low out of reset");

  a_r_id :
  assert property (@(posedge clk) disable iff (!rst_n) dr_valid |-> (32'(dr.id) < NUM_CH))
  else $error("descriptor R beat with an ID that is no channel");

  a_r_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_hs && (32'(dr.id) < NUM_CH) |-> (out_cnt_q[dr.id[CH_W-1:0]] != '0))
  else $error("descriptor R beat without a fetch in flight for its ID");

  // Per ID, the ARLEN of each fetch in flight in issue order (at most PREFETCH of one
  // channel, as each reserves a prefetch entry) and the beats of the oldest one so far.
  logic [NUM_CH-1:0][PF_SLOTS-1:0][7:0] len_q;
  logic [NUM_CH-1:0][   PTR_W-1:0]      len_wp_q;
  logic [NUM_CH-1:0][   PTR_W-1:0]      len_rp_q;
  logic [NUM_CH-1:0][         7:0]      beat_cnt_q;
  logic [  CH_W-1:0]                    r_chan;
  logic                                 r_at_len;  // this beat is beat ARLEN + 1 of its burst

  assign r_chan   = dr.id[CH_W-1:0];
  assign r_at_len = (beat_cnt_q[r_chan] == len_q[r_chan][len_rp_q[r_chan]]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_wp_q   <= '0;
      len_rp_q   <= '0;
      beat_cnt_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (ar_hs && (fetch_dar.id == AXI_ID_W'(c))) begin
          len_wp_q[c] <= len_wp_q[c] + PTR_W'(1);
        end
        if (r_hs && (dr.id == AXI_ID_W'(c))) begin
          beat_cnt_q[c] <= dr.last ? '0 : beat_cnt_q[c] + 8'd1;
          if (dr.last) len_rp_q[c] <= len_rp_q[c] + PTR_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_hs && (32'(ar_chan) < NUM_CH)) begin
      len_q[ar_chan[CH_W-1:0]][len_wp_q[ar_chan[CH_W-1:0]]] <= fetch_dar.len;
    end
  end

  a_r_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_hs && (32'(dr.id) < NUM_CH) && (out_cnt_q[r_chan] != '0) |-> (dr.last == r_at_len))
  else $error("descriptor R burst of ID %0d: RLAST not on beat ARLEN + 1", dr.id);

  // ---------------------------------------------------------------- fetches in flight
  a_inflight_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(walk_inflight) <= FETCH_INFLIGHT) && (32'(out_total) <= FETCH_INFLIGHT))
  else $error("more than FETCH_INFLIGHT descriptor fetches in flight");

  a_inflight_order :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_total) <= 32'(walk_inflight))
  else $error("issued descriptor fetches not counted in flight");

  a_lat_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_hs && (32'(ar_chan) < NUM_CH) && !regs_all_cfg[ar_chan[CH_W-1:0]].lat_class
      |-> (32'(out_total) < FETCH_INFLIGHT - 1))
  else $error("a bulk channel took the fetch in flight kept for the latency class");

  // ---------------------------------------------------------------- prefetch occupancy
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_chan_fetches :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(out_cnt_q[c]) <= PREFETCH)
    else $error("more than PREFETCH fetches of channel %0d in flight", c);

    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n)
      (32'(store_cnt[c]) + 32'(walk_res[c])) <= PREFETCH)
    else $error("prefetch occupancy of channel %0d above PREFETCH", c);
  end

  // ---------------------------------------------------------------- offers
  logic                         acc;
  logic [NUM_CH-1:0][IDX_W-1:0] next_idx_q;  // expected index of the next acceptance
  logic [NUM_CH-1:0]            next_known_q;

  assign acc = fetch_seq_valid && seq_fetch_ready[fetch_seq_desc.chan];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_idx_q   <= '0;
      next_known_q <= '1;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (ctl_all_cmd[c].ring_reset) begin
          next_idx_q[c]   <= '0;
          next_known_q[c] <= 1'b1;
        end else if (ctl_all_cmd[c].drain) begin
          next_known_q[c] <= 1'b0;
        end else if (acc && (fetch_seq_desc.chan == CH_W'(c))) begin
          next_idx_q[c] <= IDX_W'((fetch_seq_desc.index + IDX_W'(1)) & IDX_W'(ring_mask(
              regs_all_cfg[c].ring_size_log2
          )));
          next_known_q[c] <= 1'b1;
        end
      end
    end
  end

  a_offer_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_seq_valid |-> ready_q[fetch_seq_desc.chan])
  else $error("descriptor offered for a channel that was not ready");

  a_offer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc && next_known_q[fetch_seq_desc.chan]
      |-> (fetch_seq_desc.index == next_idx_q[fetch_seq_desc.chan]))
  else $error("descriptors of a channel accepted out of ring order");

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_all_err_valid |-> (fetch_all_err.code == ERR_RD_SLAVE)
                            || (fetch_all_err.code == ERR_RD_DECODE))
  else $error("descriptor read error with a code other than RD_SLAVE or RD_DECODE");

endmodule

bind ut_desc_fetch ut_desc_fetch_chk u_desc_fetch_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_all_cfg       (regs_all_cfg),
    .ctl_all_cmd        (ctl_all_cmd),
    .fetch_dar_valid    (fetch_dar_valid),
    .dar_ready          (dar_ready),
    .fetch_dar          (fetch_dar),
    .dr_valid           (dr_valid),
    .fetch_dr_ready     (fetch_dr_ready),
    .dr                 (dr),
    .fetch_seq_valid    (fetch_seq_valid),
    .fetch_seq_desc     (fetch_seq_desc),
    .seq_fetch_ready    (seq_fetch_ready),
    .fetch_all_err_valid(fetch_all_err_valid),
    .fetch_all_err      (fetch_all_err),
    .walk_inflight      (walk_inflight),
    .walk_res           (walk_res),
    .store_cnt          (store_cnt)
);
