// tb_lbuf_mon: bus and interface checks of the lbuf unit bench, on the rising edge.
// Allocation: rd_lbuf_alloc_valid equals seq_rd_valid, its metadata matches the command,
// the slot is free (a slot of a drained burst only after its last beat landed). AR: the
// payload holds while ARVALID waits; each channel's ARs come in command order with ID,
// address, LEN, SIZE, BURST, LOCK, CACHE, PROT and QOS as computed here from the command;
// no burst crosses 4 KB; at most RD_BURSTS bursts outstanding and at most RD_BURSTS
// commands in the read engine. R: RREADY never low while RVALID; the first failing code of
// each burst is recorded. Landing: every R beat is passed on unchanged one cycle after its
// handshake. Status: the head vector has at most one bit set; when nothing has changed for
// three cycles and no drain is pending, free_bulk, free_lat, lbuf_sched_held and the head
// vector equal the values computed from the bench's slot count; in every cycle the free
// slots and rd_sched_room are at most what the allocations up to the previous cycle leave.
// Busy: a channel with a command, slot, landing beat or packet entry in the two units
// shows busy in one of them. Drain (specification, read engine): in every cycle a channel
// drains, its commands not yet presented on AR (ARVALID) are cancelled: removed from the
// AR, R and landing expectations, so an AR of one of them fails the AR check; each cancel
// the read engine reports is counted for the channel's drain. AR numbers per channel (for
// the keyhole data) are counted here at the AR handshakes, as the memory model does.
module tb_lbuf_mon
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import tb_lbuf_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // commands
    input  logic                                      seq_rd_valid,
    input  rd_cmd_t                                   seq_rd_cmd,
    input  int unsigned                               issue_serial,
    // read engine to landing buffer
    input  logic                                      rd_lbuf_alloc_valid,
    input  slot_meta_t                                rd_lbuf_alloc,
    input  logic         [  SLOT_W-1:0]               lbuf_rd_alloc_slot,
    input  logic                                      rd_lbuf_land_valid,
    input  land_t                                     rd_lbuf_land,
    input  logic                                      rd_lbuf_cancel_valid,
    input  logic         [    CH_W-1:0]               rd_lbuf_cancel_chan,
    // data port read channels
    input  logic                                      ar_valid,
    input  logic                                      ar_ready,
    input  axi_ax_t                                   ar,
    input  logic                                      r_valid,
    input  logic                                      r_ready,
    input  axi_r_t                                    r,
    // status
    input  logic         [CREDIT_W-1:0]               rd_sched_room,
    input  slot_status_t                              lbuf_sched_slots,
    input  logic         [  NUM_CH-1:0]               lbuf_sched_head,
    input  logic         [  NUM_CH-1:0][CREDIT_W-1:0] lbuf_sched_held,
    input  logic         [  NUM_CH-1:0]               rd_ctl_busy,
    input  logic         [  NUM_CH-1:0]               lbuf_ctl_busy,
    // counts for the report
    output int unsigned                               max_outstanding,
    output int unsigned                               n_ar,
    output int unsigned                               n_status_checks
);

  localparam int STABLE = 3;  // cycles without a change before the status is compared

  int unsigned outstanding;
  bit          ar_wait;
  axi_ax_t     ar_hold;
  bit          r_prev;
  axi_r_t      r_prev_beat;
  int unsigned ar_seen     [NUM_CH];  // AR handshakes per channel

  // ---------------------------------------------------------------- allocation
  task automatic check_alloc();
    int unsigned i;
    int          sl;
    rd_cmd_t     k;
    if (rd_lbuf_alloc_valid != seq_rd_valid) begin
      fail($sformatf(
           "rd_lbuf_alloc_valid %0b with seq_rd_valid %0b", rd_lbuf_alloc_valid, seq_rd_valid));
    end
    if (!seq_rd_valid) return;
    i = ring(issue_serial);
    k = cmds[i].cmd;
    if (rd_lbuf_alloc.chan != k.chan || rd_lbuf_alloc.bytes != k.bytes ||
        rd_lbuf_alloc.fixed != k.fixed || rd_lbuf_alloc.lat != k.lat ||
        rd_lbuf_alloc.pkt_first != k.pkt_first || rd_lbuf_alloc.pkt_last != k.pkt_last ||
        rd_lbuf_alloc.desc_last != k.desc_last ||
        (k.bytes != 0 && rd_lbuf_alloc.first_lane != (k.fixed ? '0 : k.addr[LANE_W-1:0])))
    begin
      fail($sformatf(
           "allocation metadata %p does not match command %0d", rd_lbuf_alloc, issue_serial));
    end
    sl = int'(lbuf_rd_alloc_slot);
    if (sl >= LBUF_SLOTS) begin
      fail($sformatf("allocated slot %0d out of range", sl));
      return;
    end
    if (slot_owner[sl] >= 0) begin
      int unsigned o;
      o = ring(slot_owner[sl]);
      if (slot_drained[sl] &&
          (cmds[o].null_burst || (cmds[o].land_cyc >= 0) || cmds[o].cancelled)) begin
        // the buffer freed a drained slot
        held[cmds[o].cmd.chan]--;
        if (cmds[o].cmd.lat) held_lat--;
      end else begin
        fail($sformatf(
             "slot %0d allocated to command %0d while held by command %0d",
             sl,
             issue_serial,
             slot_owner[sl]
             ));
      end
    end
    slot_owner[sl]    = int'(issue_serial);
    slot_drained[sl]  = 1'b0;
    cmds[i].slot      = sl;
    cmds[i].alloc_cyc = cyc;
    held[k.chan]++;
    if (k.lat) held_lat++;
    last_event_cyc = cyc;
  endtask

  // ---------------------------------------------------------------- AR
  task automatic check_ar();
    int unsigned        i;
    int unsigned        s;
    rd_cmd_t            k;
    logic        [63:0] wa;
    if (ar_wait && (!ar_valid || ar != ar_hold)) begin
      fail("AR withdrawn or changed while ARVALID waited for ARREADY");
    end
    ar_wait = ar_valid && !ar_ready;
    ar_hold = ar;
    if (!(ar_valid && ar_ready)) return;
    n_ar++;
    if (int'(ar.id) >= NUM_CH) begin
      fail($sformatf("ARID %0d is not a channel", ar.id));
      return;
    end
    if (ar_q[ar.id].size() == 0) begin
      fail($sformatf("AR of channel %0d with no command waiting (address %h)", ar.id, ar.addr));
      return;
    end
    s              = ar_q[ar.id].pop_front();
    i              = ring(s);
    k              = cmds[i].cmd;
    cmds[i].ar_seq = ar_seen[ar.id];
    ar_seen[ar.id]++;
    wa = cmds[i].word_addr;
    if (!(ar.addr == ADDR_W'(wa) || (!k.fixed && ar.addr == k.addr)) ||
        int'(ar.len) != int'(cmds[i].beats) - 1 || ar.size != AXI_SIZE_DATA ||
        ar.burst != (k.fixed ? AXI_BURST_FIXED : AXI_BURST_INCR) || ar.lock != 1'b0 ||
        ar.cache != k.attr.cache || ar.prot != k.attr.prot || ar.qos != k.attr.qos) begin
      fail($sformatf(
           {
             "AR of command %0d: addr %h len %0d size %0d burst %0d lock %0b ",
             "cache %h prot %h qos %h; expected addr %h len %0d size %0d burst %0d",
             " lock 0 cache %h prot %h qos %h"
           },
           s,
           ar.addr,
           ar.len,
           ar.size,
           ar.burst,
           ar.lock,
           ar.cache,
           ar.prot,
           ar.qos,
           ADDR_W'(wa),
           cmds[i].beats - 1,
           AXI_SIZE_DATA,
           k.fixed ? AXI_BURST_FIXED : AXI_BURST_INCR,
           k.attr.cache,
           k.attr.prot,
           k.attr.qos
           ));
    end
    if (!k.fixed && (wa >> 12) != ((wa + 64'(cmds[i].beats * DATA_BYTES) - 64'd1) >> 12)) begin
      fail($sformatf("AR of command %0d crosses 4 KB", s));
    end
    outstanding++;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
    if (outstanding > RD_BURSTS) begin
      fail($sformatf("%0d read bursts outstanding, more than %0d", outstanding, RD_BURSTS));
    end
  endtask

  // ---------------------------------------------------------------- drain cancels
  // After this cycle's AR handshake: a command presented and not taken is kept, every
  // other command of a draining channel still waiting for its AR is cancelled. They are
  // the channel's youngest, so they are the tails of its AR, R and landing expectations.
  task automatic check_cancel();
    for (int c = 0; c < NUM_CH; c++) begin
      int keep;
      if (!chan_drain[c]) continue;
      keep = (ar_valid && !ar_ready && int'(ar.id) == c) ? 1 : 0;
      while (ar_q[c].size() > keep) begin
        int unsigned s;
        s = ar_q[c].pop_back();
        if (r_q[c].size() == 0 || r_q[c][$] != s || land_q[c].size() == 0 ||
            land_q[c][$] != s) begin
          fail($sformatf("cancel of command %0d: not the youngest of channel %0d", s, c));
        end else begin
          void'(r_q[c].pop_back());
          void'(land_q[c].pop_back());
        end
        cmds[ring(s)].cancelled = 1'b1;
        n_cancel++;
        cancel_exp[c]++;
      end
    end
    if (rd_lbuf_cancel_valid) begin
      if (int'(rd_lbuf_cancel_chan) >= NUM_CH || !chan_drain[rd_lbuf_cancel_chan]) begin
        fail($sformatf("cancel reported for channel %0d, not draining", rd_lbuf_cancel_chan));
      end else begin
        cancel_seen[rd_lbuf_cancel_chan]++;
      end
    end
  endtask

  // ---------------------------------------------------------------- R and landing
  task automatic check_r();
    int unsigned i;
    int unsigned s;
    if (r_valid && !r_ready) fail("RREADY low while RVALID is high");
    if (!(r_valid && r_ready)) return;
    if (int'(r.id) >= NUM_CH || r_q[r.id].size() == 0) begin
      fail($sformatf("R beat of ID %0d with no burst outstanding", r.id));
      return;
    end
    s = r_q[r.id][0];
    i = ring(s);
    cmds[i].r_beats++;
    if (resp_code(r.resp) != ERR_OK && !cmds[i].r_err_seen) begin
      cmds[i].r_err_seen = 1'b1;
      cmds[i].r_err      = resp_code(r.resp);
    end
    if (r.last != (cmds[i].r_beats == cmds[i].beats)) begin
      fail($sformatf(
           "R last %0b on beat %0d of %0d (command %0d)", r.last, cmds[i].r_beats, cmds[i].beats, s
           ));
    end
    if (resp_code(
            r.resp
        ) != ERR_OK && cmds[i].r_err_seen && resp_code(
            r.resp
        ) != cmds[i].r_err) begin
      n_multi_err++;
    end
    if (r.last) begin
      void'(r_q[r.id].pop_front());
      cmds[i].r_done_cyc = cyc;
      outstanding--;
    end
  endtask

  task automatic check_land();
    int unsigned i;
    int unsigned s;
    if (rd_lbuf_land_valid != r_prev) begin
      fail($sformatf(
           "rd_lbuf_land_valid %0b one cycle after an R handshake %0b", rd_lbuf_land_valid, r_prev
           ));
    end else if (r_prev) begin
      if (rd_lbuf_land.chan != CH_W'(r_prev_beat.id) || rd_lbuf_land.data != r_prev_beat.data
          || rd_lbuf_land.resp != r_prev_beat.resp || rd_lbuf_land.last != r_prev_beat.last)
      begin
        fail($sformatf("landing beat of channel %0d differs from its R beat", r_prev_beat.id));
      end
      if (int'(r_prev_beat.id) < NUM_CH && land_q[r_prev_beat.id].size() > 0) begin
        s = land_q[r_prev_beat.id][0];
        i = ring(s);
        cmds[i].land_beats++;
        if (cmds[i].land_beats == cmds[i].beats) begin
          cmds[i].land_cyc = cyc;
          void'(land_q[r_prev_beat.id].pop_front());
        end
      end
    end
    r_prev      = r_valid && r_ready;
    r_prev_beat = r;
  endtask

  // ---------------------------------------------------------------- status
  task automatic check_status();
    int                total;
    int                free_lat;
    int                free_bulk;
    logic [NUM_CH-1:0] head;
    bit                quiet;
    if (!$onehot0(lbuf_sched_head)) begin
      fail($sformatf("lbuf_sched_head %b has more than one bit set", lbuf_sched_head));
    end
    quiet = (cyc - last_event_cyc >= STABLE);
    for (int c = 0; c < NUM_CH; c++) quiet &= !chan_drain[c];
    for (int sl = 0; sl < LBUF_SLOTS; sl++) quiet &= !slot_drained[sl];
    if (!quiet) return;
    n_status_checks++;
    total = 0;
    for (int c = 0; c < NUM_CH; c++) total += held[c];
    free_lat  = (LAT_SLOTS > held_lat) ? LAT_SLOTS - held_lat : 0;
    free_bulk = LBUF_SLOTS - total - free_lat;
    // The packet-order room caps both (it binds only while dead entries wait).
    begin
      int behind;
      int room;
      behind = (pkt_bulk_q.size() > 1) ? pkt_bulk_q.size() - 1 : 0;
      if (pkt_lat_q.size() > 1 && pkt_lat_q.size() - 1 > behind) behind = pkt_lat_q.size() - 1;
      room = (LBUF_SLOTS > behind) ? LBUF_SLOTS - behind : 0;
      if (free_lat > room) free_lat = room;
      if (free_bulk > room + HEAD_RESERVE) free_bulk = room + HEAD_RESERVE;
    end
    if (int'(lbuf_sched_slots.free_bulk) != free_bulk ||
        int'(lbuf_sched_slots.free_lat) != free_lat) begin
      fail($sformatf(
           "slot status free_bulk %0d free_lat %0d, expected %0d %0d",
           lbuf_sched_slots.free_bulk,
           lbuf_sched_slots.free_lat,
           free_bulk,
           free_lat
           ));
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (int'(lbuf_sched_held[c]) != held[c]) begin
        fail($sformatf("lbuf_sched_held[%0d] %0d, expected %0d", c, lbuf_sched_held[c], held[c]));
      end
    end
    head = '0;
    if (pkt_bulk_q.size() > 0) begin
      int unsigned h;
      h = pkt_bulk_q[0].chan;
      if (count_chan(pkt_bulk_q, h) == 1 && pkt_open[h] && !pkt_bulk_q[0].dead && !chan_drain[h])
        head[h] = 1'b1;
    end
    if (lbuf_sched_head != head) begin
      fail($sformatf("lbuf_sched_head %b, expected %b", lbuf_sched_head, head));
    end
  endtask

  // Upper bounds that hold in every cycle: the registered status includes every allocation
  // up to the previous cycle (frees may show later).
  task automatic check_bounds();
    int in_engine;
    int held_nd;
    in_engine = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      foreach (r_q[c][i]) begin
        if (cmds[ring(r_q[c][i])].alloc_cyc >= 0 && cmds[ring(r_q[c][i])].alloc_cyc < cyc)
          in_engine++;
      end
    end
    if (int'(rd_sched_room) > RD_BURSTS - in_engine) begin
      fail($sformatf(
           "rd_sched_room %0d with %0d bursts in the read engine", rd_sched_room, in_engine));
    end
    held_nd = 0;
    for (int c = 0; c < NUM_CH; c++) held_nd += held[c];
    for (int sl = 0; sl < LBUF_SLOTS; sl++) held_nd -= int'(slot_drained[sl]);
    if (int'(lbuf_sched_slots.free_bulk) + int'(lbuf_sched_slots.free_lat) >
        LBUF_SLOTS - held_nd) begin
      fail($sformatf(
           "slot status free_bulk %0d free_lat %0d with %0d slots held",
           lbuf_sched_slots.free_bulk,
           lbuf_sched_slots.free_lat,
           held_nd
           ));
    end
  endtask

  // ---------------------------------------------------------------- busy
  task automatic check_busy();
    for (int c = 0; c < NUM_CH; c++) begin
      string why;
      why = "";
      foreach (slot_q[c][i]) begin
        if (cmds[ring(
                slot_q[c][i]
            )].alloc_cyc >= 0 && cmds[ring(
                slot_q[c][i]
            )].alloc_cyc < cyc) begin
          why = "holds a slot";
          break;
        end
      end
      if (land_q[c].size() > 0 && cmds[ring(
              land_q[c][0]
          )].alloc_cyc >= 0 && cmds[ring(
              land_q[c][0]
          )].alloc_cyc < cyc) begin
        why = "has beats to land";
      end
      // dead entries (of a drained channel) are no work of the channel
      foreach (pkt_bulk_q[i]) begin
        if (pkt_bulk_q[i].chan == c && pkt_bulk_q[i].push_cyc < cyc && !pkt_bulk_q[i].dead)
          why = "has a packet entry";
      end
      foreach (pkt_lat_q[i]) begin
        if (pkt_lat_q[i].chan == c && pkt_lat_q[i].push_cyc < cyc && !pkt_lat_q[i].dead)
          why = "has a packet entry";
      end
      if (why != "" && !rd_ctl_busy[c] && !lbuf_ctl_busy[c]) begin
        fail($sformatf("channel %0d %s but neither unit shows it busy", c, why));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding     = 0;
      max_outstanding = 0;
      n_ar            = 0;
      n_status_checks = 0;
      ar_wait         = 1'b0;
      r_prev          = 1'b0;
      for (int c = 0; c < NUM_CH; c++) ar_seen[c] = 0;
    end else begin
      int in_engine;
      check_bounds();
      check_alloc();
      check_ar();
      check_cancel();
      check_r();
      check_land();
      check_status();
      check_busy();
      in_engine = 0;
      for (int c = 0; c < NUM_CH; c++) in_engine += r_q[c].size();
      if (in_engine > RD_BURSTS) begin
        fail($sformatf(
             "%0d bursts queued or outstanding in the read engine, more than %0d",
             in_engine,
             RD_BURSTS
             ));
      end
    end
  end

endmodule
