// tb_lbuf: self-checking unit bench of the read engine (ut_rd_eng) with the landing
// buffer (ut_lbuf).
// tb_lbuf_seq issues burst commands as the sequencer and scheduler would, tb_lbuf_axi_slave
// answers the data port AR/R channels, tb_lbuf_cons consumes the slots as the egress packer
// would, tb_lbuf_mon checks the bus and the interfaces. Knobs (ARREADY rate, latency, R
// gaps, beat interleaving across IDs, error rate, consumer rate, credits, active and
// latency-class channels) are drawn from the seed. Phases: random traffic with drains of
// single channels (half of them of the channel being consumed); a consumer stall of
// STALL_CYC cycles, with one drain, while reads are outstanding; drains while ARREADY is
// held low and commands of the drained channel wait behind the AR register (none of them
// may reach the bus; they are cancelled and their slots freed); more traffic and its end
// (every slot consumed, busy low, the slot status back to its reset value); one bulk packet
// longer than the buffer with the consumer stalled, which must get the last bulk slot
// through the head vector, and its end. Ends with one line "RESULT: PASS lbuf" or
// "RESULT: FAIL lbuf: <reason>"; a cycle watchdog fails a hung run.
module tb_lbuf;
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import tb_lbuf_pkg::*;

  localparam time HALF = 1ns;
  localparam int RUN1_CYC = 40000;
  localparam int STALL_CYC = 4000;
  localparam int RUN2_CYC = 10000;
  localparam int DRAINS = 12;  // drains in the random traffic, one more in the stall
  localparam int DRAIN_SEEK = 200;  // cycles a drain waits for its channel to have a burst out
  localparam int WATCHDOG_CYC = 200000;
  localparam int DRAIN_WAIT = 20000;  // cycles for a drained channel's bursts to return
  localparam int IDLE_WAIT = 32;  // cycles for busy to fall once nothing is outstanding
  localparam int END_WAIT = 40000;  // cycles for all traffic to be consumed at the end
  localparam int RESERVE_HOLD = 500;  // cycles the consumer stays stalled on a full buffer
  localparam int HOLD_DRAINS = 4;  // drains while ARREADY is held low
  localparam int HOLD_SEEK = 400;  // cycles to find a command waiting behind the AR register
  localparam int HOLD_CYC = 120;  // cycles ARREADY stays low after the drain starts

  // ---------------------------------------------------------------- clock, reset, knobs
  logic                     clk = 1'b0;
  logic                     rst_n;
  int unsigned              k_arready_pct;
  bit                       k_ar_stall;
  bit                       ar_hold;
  int unsigned              k_lat_min;
  int unsigned              k_lat_max;
  int unsigned              k_rgap_pct;
  bit                       k_interleave;
  int unsigned              k_err_pm;
  int unsigned              k_read_pct;
  int unsigned              k_issue_pct;
  int unsigned              k_credit      [NUM_CH];
  logic        [NUM_CH-1:0] k_active;
  logic        [NUM_CH-1:0] k_lat;
  bit                       cons_stall;
  bit                       seq_stop;
  int                       only_chan;
  bit                       long_pkt;
  bit                       seq_idle;
  bit                       cons_idle;

  always #(HALF) clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // Cycles with ARVALID waiting for ARREADY (the AR queue does not move).
  longint ar_wait_cyc = 0;
  always @(posedge clk) if (rd_mar_valid && !mar_ready) ar_wait_cyc <= ar_wait_cyc + 1;

  // ---------------------------------------------------------------- DUT signals
  chan_cmd_t    [  NUM_CH-1:0]               ctl_all_cmd;
  logic                                      seq_rd_valid;
  rd_cmd_t                                   seq_rd_cmd;
  logic         [CREDIT_W-1:0]               rd_sched_room;
  logic                                      rd_mar_valid;
  logic                                      mar_ready;
  axi_ax_t                                   rd_mar;
  logic                                      mr_valid;
  logic                                      rd_mr_ready;
  axi_r_t                                    mr;
  logic                                      rd_lbuf_alloc_valid;
  slot_meta_t                                rd_lbuf_alloc;
  logic         [  SLOT_W-1:0]               lbuf_rd_alloc_slot;
  logic                                      rd_lbuf_land_valid;
  land_t                                     rd_lbuf_land;
  logic                                      rd_lbuf_cancel_valid;
  logic         [    CH_W-1:0]               rd_lbuf_cancel_chan;
  logic         [  NUM_CH-1:0]               rd_ctl_busy;
  slot_status_t                              lbuf_sched_slots;
  logic         [  NUM_CH-1:0]               lbuf_sched_head;
  logic         [  NUM_CH-1:0][CREDIT_W-1:0] lbuf_sched_held;
  pkt_head_t                                 lbuf_pack_pkt;
  pkt_head_t                                 lbuf_pack_lat_pkt;
  logic                                      pack_lbuf_pkt_pop;
  logic                                      pack_lbuf_lat_pkt_pop;
  logic         [    CH_W-1:0]               pack_lbuf_chan;
  slot_head_t                                lbuf_pack_head;
  logic                                      pack_lbuf_rd_valid;
  lbuf_rd_t                                  pack_lbuf_rd;
  logic                                      lbuf_pack_rdata_valid;
  logic         [  DATA_W-1:0]               lbuf_pack_rdata;
  logic                                      pack_lbuf_pop_valid;
  logic         [    CH_W-1:0]               pack_lbuf_pop_chan;
  logic         [  NUM_CH-1:0]               lbuf_ctl_busy;
  int unsigned                               issue_serial;
  int unsigned                               max_outstanding;
  int unsigned                               n_ar;
  int unsigned                               n_status_checks;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      ctl_all_cmd[c].accept     = k_active[c] && !chan_drain[c];
      ctl_all_cmd[c].halt       = 1'b0;
      ctl_all_cmd[c].drain      = chan_drain[c];
      ctl_all_cmd[c].ring_reset = 1'b0;
    end
  end

  // ---------------------------------------------------------------- units under test
  ut_rd_eng u_rd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_all_cmd         (ctl_all_cmd),
      .seq_rd_valid        (seq_rd_valid),
      .seq_rd_cmd          (seq_rd_cmd),
      .rd_sched_room       (rd_sched_room),
      .rd_mar_valid        (rd_mar_valid),
      .mar_ready           (mar_ready),
      .rd_mar              (rd_mar),
      .mr_valid            (mr_valid),
      .rd_mr_ready         (rd_mr_ready),
      .mr                  (mr),
      .rd_lbuf_alloc_valid (rd_lbuf_alloc_valid),
      .rd_lbuf_alloc       (rd_lbuf_alloc),
      .lbuf_rd_alloc_slot  (lbuf_rd_alloc_slot),
      .rd_lbuf_land_valid  (rd_lbuf_land_valid),
      .rd_lbuf_land        (rd_lbuf_land),
      .rd_lbuf_cancel_valid(rd_lbuf_cancel_valid),
      .rd_lbuf_cancel_chan (rd_lbuf_cancel_chan),
      .rd_ctl_busy         (rd_ctl_busy)
  );

  ut_lbuf u_lbuf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_cmd          (ctl_all_cmd),
      .rd_lbuf_alloc_valid  (rd_lbuf_alloc_valid),
      .rd_lbuf_alloc        (rd_lbuf_alloc),
      .lbuf_rd_alloc_slot   (lbuf_rd_alloc_slot),
      .rd_lbuf_land_valid   (rd_lbuf_land_valid),
      .rd_lbuf_land         (rd_lbuf_land),
      .rd_lbuf_cancel_valid (rd_lbuf_cancel_valid),
      .rd_lbuf_cancel_chan  (rd_lbuf_cancel_chan),
      .lbuf_sched_slots     (lbuf_sched_slots),
      .lbuf_sched_head      (lbuf_sched_head),
      .lbuf_sched_held      (lbuf_sched_held),
      .lbuf_pack_pkt        (lbuf_pack_pkt),
      .lbuf_pack_lat_pkt    (lbuf_pack_lat_pkt),
      .pack_lbuf_pkt_pop    (pack_lbuf_pkt_pop),
      .pack_lbuf_lat_pkt_pop(pack_lbuf_lat_pkt_pop),
      .pack_lbuf_chan       (pack_lbuf_chan),
      .lbuf_pack_head       (lbuf_pack_head),
      .pack_lbuf_rd_valid   (pack_lbuf_rd_valid),
      .pack_lbuf_rd         (pack_lbuf_rd),
      .lbuf_pack_rdata_valid(lbuf_pack_rdata_valid),
      .lbuf_pack_rdata      (lbuf_pack_rdata),
      .pack_lbuf_pop_valid  (pack_lbuf_pop_valid),
      .pack_lbuf_pop_chan   (pack_lbuf_pop_chan),
      .lbuf_ctl_busy        (lbuf_ctl_busy)
  );

  // ---------------------------------------------------------------- bench components
  tb_lbuf_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .chan_active     (k_active),
      .chan_lat        (k_lat),
      .credit          (k_credit),
      .issue_pct       (k_issue_pct),
      .stop            (seq_stop),
      .only_chan       (only_chan),
      .long_pkt        (long_pkt),
      .idle            (seq_idle),
      .rd_sched_room   (rd_sched_room),
      .lbuf_sched_slots(lbuf_sched_slots),
      .lbuf_sched_head (lbuf_sched_head),
      .seq_rd_valid    (seq_rd_valid),
      .seq_rd_cmd      (seq_rd_cmd),
      .issue_serial    (issue_serial)
  );

  tb_lbuf_axi_slave u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .arready_pct(k_arready_pct),
      .ar_stall   (k_ar_stall),
      .ar_hold    (ar_hold),
      .lat_min    (k_lat_min),
      .lat_max    (k_lat_max),
      .rgap_pct   (k_rgap_pct),
      .interleave (k_interleave),
      .err_pm     (k_err_pm),
      .ar_valid   (rd_mar_valid),
      .ar_ready   (mar_ready),
      .ar         (rd_mar),
      .r_valid    (mr_valid),
      .r_ready    (rd_mr_ready),
      .r          (mr)
  );

  tb_lbuf_cons u_cons (
      .clk                  (clk),
      .rst_n                (rst_n),
      .read_pct             (k_read_pct),
      .stall                (cons_stall),
      .lbuf_pack_pkt        (lbuf_pack_pkt),
      .lbuf_pack_lat_pkt    (lbuf_pack_lat_pkt),
      .pack_lbuf_pkt_pop    (pack_lbuf_pkt_pop),
      .pack_lbuf_lat_pkt_pop(pack_lbuf_lat_pkt_pop),
      .pack_lbuf_chan       (pack_lbuf_chan),
      .lbuf_pack_head       (lbuf_pack_head),
      .pack_lbuf_rd_valid   (pack_lbuf_rd_valid),
      .pack_lbuf_rd         (pack_lbuf_rd),
      .lbuf_pack_rdata_valid(lbuf_pack_rdata_valid),
      .lbuf_pack_rdata      (lbuf_pack_rdata),
      .pack_lbuf_pop_valid  (pack_lbuf_pop_valid),
      .pack_lbuf_pop_chan   (pack_lbuf_pop_chan),
      .idle                 (cons_idle)
  );

  tb_lbuf_mon u_mon (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_rd_valid        (seq_rd_valid),
      .seq_rd_cmd          (seq_rd_cmd),
      .issue_serial        (issue_serial),
      .rd_lbuf_alloc_valid (rd_lbuf_alloc_valid),
      .rd_lbuf_alloc       (rd_lbuf_alloc),
      .lbuf_rd_alloc_slot  (lbuf_rd_alloc_slot),
      .rd_lbuf_land_valid  (rd_lbuf_land_valid),
      .rd_lbuf_land        (rd_lbuf_land),
      .rd_lbuf_cancel_valid(rd_lbuf_cancel_valid),
      .rd_lbuf_cancel_chan (rd_lbuf_cancel_chan),
      .ar_valid            (rd_mar_valid),
      .ar_ready            (mar_ready),
      .ar                  (rd_mar),
      .r_valid             (mr_valid),
      .r_ready             (rd_mr_ready),
      .r                   (mr),
      .rd_sched_room       (rd_sched_room),
      .lbuf_sched_slots    (lbuf_sched_slots),
      .lbuf_sched_head     (lbuf_sched_head),
      .lbuf_sched_held     (lbuf_sched_held),
      .rd_ctl_busy         (rd_ctl_busy),
      .lbuf_ctl_busy       (lbuf_ctl_busy),
      .max_outstanding     (max_outstanding),
      .n_ar                (n_ar),
      .n_status_checks     (n_status_checks)
  );

  // ---------------------------------------------------------------- reporting
  task automatic finish_test();
    if (err_count == 0) begin
      $display("RESULT: PASS lbuf");
      $finish;
      return;
    end
    $display("RESULT: FAIL lbuf: %0d errors, first at %s", err_count, first_err);
    $fatal(1, "lbuf unit bench failed");
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Nothing of the channel outstanding in the bench's model.
  function automatic bit chan_quiet(input int c);
    return ar_q[c].size() == 0 && r_q[c].size() == 0 && land_q[c].size() == 0 &&
        count_chan(pkt_bulk_q, c) == 0 && count_chan(pkt_lat_q, c) == 0;
  endfunction

  // Drain channel c until both units show it idle, then release it.
  task automatic drain_chan(input int c);
    int     n;
    longint c0;
    longint s0;
    @(posedge clk);
    chan_drain[c] <= 1'b1;
    n_drains++;
    n = 0;
    while (!chan_quiet(
        c
    ) && n < DRAIN_WAIT) begin
      @(negedge clk);
      n++;
    end
    if (!chan_quiet(c)) begin
      fail($sformatf(
           {
             "drain of channel %0d: not done after %0d cycles: %0d ARs, %0d bursts and",
             " %0d landings pending, %0d+%0d packet entries"
           },
           c,
           DRAIN_WAIT,
           ar_q[c].size(),
           r_q[c].size(),
           land_q[c].size(),
           count_chan(
               pkt_bulk_q, c
           ),
           count_chan(
               pkt_lat_q, c
           )
           ));
      $display("  consumer active %0b channel %0d, bulk head %p, latency head %p, bench order %p",
               !u_cons.idle, u_cons.cur_chan, lbuf_pack_pkt, lbuf_pack_lat_pkt, pkt_bulk_q);
      $display("  held %p lat %0d status %p head %p slot_q0 %p", held, held_lat, lbuf_sched_slots,
               lbuf_pack_head, slot_q[0]);
      $display("  cons next_beat %0d pop_due %0b set %0d stall %0b seq room %0d", u_cons.next_beat,
               u_cons.pkt_pop_due, u_cons.chan_set_cyc, cons_stall, rd_sched_room);
      $display("  gen ch0 in_pkt %0b null_due %0b rem %0d", u_seq.st[0].in_pkt,
               u_seq.st[0].null_due, u_seq.st[0].rem);
    end
    // A cancelled command behind another channel's AR leaves the AR queue only when the
    // queue moves: cycles with ARVALID waiting for ARREADY are not counted.
    c0 = cyc;
    s0 = ar_wait_cyc;
    while ((rd_ctl_busy[c] || lbuf_ctl_busy[c]) && (cyc - c0) - (ar_wait_cyc - s0) < IDLE_WAIT)
    begin
      @(negedge clk);
    end
    if (rd_ctl_busy[c] || lbuf_ctl_busy[c]) begin
      fail($sformatf(
           "drain of channel %0d: busy (rd %0b lbuf %0b) %0d cycles after its last beat",
           c,
           rd_ctl_busy[c],
           lbuf_ctl_busy[c],
           IDLE_WAIT
           ));
    end
    if (cancel_seen[c] != cancel_exp[c]) begin
      fail($sformatf(
           "drain of channel %0d: %0d cancels reported, %0d commands cancelled",
           c,
           cancel_seen[c],
           cancel_exp[c]
           ));
    end
    cancel_seen[c] = 0;
    cancel_exp[c]  = 0;
    // the buffer has freed the channel's slots
    for (int sl = 0; sl < LBUF_SLOTS; sl++) begin
      if (slot_drained[sl] && cmds[ring(slot_owner[sl])].cmd.chan == CH_W'(c)) begin
        held[c]--;
        if (cmds[ring(slot_owner[sl])].cmd.lat) held_lat--;
        slot_owner[sl]   = -1;
        slot_drained[sl] = 1'b0;
      end
    end
    if (held[c] != 0) fail($sformatf("drain of channel %0d: bench count %0d slots", c, held[c]));
    @(posedge clk);
    chan_drain[c] <= 1'b0;
    last_event_cyc = cyc;
  endtask

  // n_drain drains spread over span cycles; each waits (a while) for its channel to have a
  // burst on the bus, and half of them take the channel being consumed.
  task automatic drains(input int n_drain, input int span);
    for (int d = 0; d < n_drain; d++) begin
      int c;
      int n;
      wait_cycles($urandom_range(span / n_drain, span / (2 * n_drain)));
      if ($urandom_range(1) && !u_cons.idle) c = int'(u_cons.cur_chan);
      else begin
        do c = $urandom_range(NUM_CH - 1); while (!k_active[c]);
      end
      n = 0;
      while (r_q[c].size() == 0 && n < DRAIN_SEEK) begin
        @(negedge clk);
        n++;
      end
      drain_chan(c);
    end
  endtask

  // ARREADY held low until commands of a channel wait behind the AR register, then that
  // channel is drained; ARREADY is released HOLD_CYC cycles later. Its waiting commands
  // must be cancelled (the monitor fails an AR of one of them).
  task automatic ar_hold_drain();
    int          c;
    int          n;
    int unsigned can0;
    can0    = n_cancel;
    ar_hold = 1'b1;
    c       = -1;
    n       = 0;
    while (c < 0 && n < HOLD_SEEK) begin
      @(negedge clk);
      n++;
      for (int i = 0; i < NUM_CH; i++) begin
        int keep;
        keep = (rd_mar_valid && int'(rd_mar.id) == i) ? 1 : 0;
        if (k_active[i] && ar_q[i].size() > keep) c = i;
      end
    end
    if (c < 0) begin
      fail($sformatf(
           "ARREADY held: no command queued behind the AR register in %0d cycles", HOLD_SEEK));
      ar_hold = 1'b0;
      return;
    end
    fork
      begin
        wait_cycles(HOLD_CYC);
        ar_hold = 1'b0;
      end
      drain_chan(c);
    join
    if (n_cancel == can0) fail($sformatf("ARREADY held: no command of channel %0d cancelled", c));
  endtask

  // Stop issuing, let every slot be consumed, then expect the reset state.
  task automatic end_traffic(input string when, input int unsigned room0);
    int n;
    seq_stop = 1'b1;
    n        = 0;
    while (!(seq_idle && cons_idle && pkt_bulk_q.size() == 0 && pkt_lat_q.size() == 0) &&
           n < END_WAIT) begin
      @(negedge clk);
      n++;
    end
    if (n >= END_WAIT) fail($sformatf("%s: traffic not consumed", when));
    for (int c = 0; c < NUM_CH; c++) begin
      if (slot_q[c].size() != 0) fail($sformatf("%s: channel %0d has slots left", when, c));
    end
    n = 0;
    while ((rd_ctl_busy != '0 || lbuf_ctl_busy != '0) && n < IDLE_WAIT) begin
      @(negedge clk);
      n++;
    end
    wait_cycles(4);
    check_reset_state(when, room0);
  endtask

  // One bulk channel with full credit issues a packet longer than the buffer while the
  // consumer stalls: the bulk slots run out and the last one is taken through the head
  // vector; latency-class packets take the latency reserve meanwhile.
  task automatic reserve_phase();
    int          c;
    int unsigned cred  [NUM_CH];
    int unsigned head0;
    int          n;
    do c = $urandom_range(NUM_CH - 1); while (!k_active[c] || k_lat[c]);
    cred = k_credit;
    for (int i = 0; i < NUM_CH; i++) if (i == c || k_lat[i]) k_credit[i] = LBUF_SLOTS;
    head0      = n_head_res;
    only_chan  = c;
    long_pkt   = 1'b1;
    cons_stall = 1'b1;
    seq_stop   = 1'b0;
    n          = 0;
    while (int'(lbuf_sched_slots.free_bulk) > 0 && n < END_WAIT) begin
      @(negedge clk);
      n++;
    end
    wait_cycles(RESERVE_HOLD);
    if (n_head_res == head0) begin
      fail($sformatf(
           {
             "reserve phase: channel %0d never took the head reserve (free_bulk %0d,",
             " head vector %b)"
           },
           c,
           lbuf_sched_slots.free_bulk,
           lbuf_sched_head
           ));
    end
    if (k_lat != '0 && lbuf_sched_slots.free_lat != '0) begin
      fail($sformatf(
           "reserve phase: %0d latency reserve slots left unused", lbuf_sched_slots.free_lat));
    end
    if (int'(lbuf_sched_slots.free_bulk) != 0 || lbuf_sched_head != (NUM_CH'(1) << c)) begin
      fail($sformatf(
           "reserve phase: free_bulk %0d, head vector %b, expected 0 and channel %0d",
           lbuf_sched_slots.free_bulk,
           lbuf_sched_head,
           c
           ));
    end
    $display("tb_lbuf: reserve phase on channel %0d: %0d bursts on the head reserve", c,
             n_head_res - head0);
    seq_stop   = 1'b1;
    cons_stall = 1'b0;
    long_pkt   = 1'b0;
    only_chan  = -1;
    k_credit   = cred;
  endtask

  // Values of the reset state.
  task automatic check_reset_state(input string when, input int unsigned room0);
    if (int'(lbuf_sched_slots.free_bulk) != LBUF_SLOTS - LAT_SLOTS ||
        int'(lbuf_sched_slots.free_lat) != LAT_SLOTS) begin
      fail($sformatf(
           "%s: slot status %0d %0d, expected %0d %0d",
           when,
           lbuf_sched_slots.free_bulk,
           lbuf_sched_slots.free_lat,
           LBUF_SLOTS - LAT_SLOTS,
           LAT_SLOTS
           ));
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (lbuf_sched_held[c] != '0) fail($sformatf("%s: channel %0d holds slots", when, c));
    end
    if (lbuf_sched_head != '0) fail($sformatf("%s: head vector %b", when, lbuf_sched_head));
    if (lbuf_pack_pkt.valid || lbuf_pack_lat_pkt.valid) fail($sformatf("%s: packet order", when));
    if (rd_ctl_busy != '0 || lbuf_ctl_busy != '0) begin
      fail($sformatf("%s: busy rd %b lbuf %b", when, rd_ctl_busy, lbuf_ctl_busy));
    end
    if (rd_sched_room == '0 || int'(rd_sched_room) > RD_BURSTS) begin
      fail($sformatf("%s: rd_sched_room %0d", when, rd_sched_room));
    end
    if (room0 != 0 && int'(rd_sched_room) != room0) begin
      fail($sformatf("%s: rd_sched_room %0d, %0d after reset", when, rd_sched_room, room0));
    end
    if (rd_mar_valid) fail($sformatf("%s: ARVALID high", when));
  endtask

  // ---------------------------------------------------------------- test sequence
  initial begin : main
    int unsigned room0;
    int          n;
    int          n_act;
    rst_n          = 1'b0;
    ar_hold        = 1'b0;
    n_cancel       = 0;
    cons_stall     = 1'b0;
    seq_stop       = 1'b1;
    only_chan      = -1;
    long_pkt       = 1'b0;
    cyc            = 0;
    err_count      = 0;
    first_err      = "";
    held_lat       = 0;
    last_event_cyc = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      held[c]        = 0;
      pkt_open[c]    = 1'b0;
      chan_drain[c]  = 1'b0;
      cancel_exp[c]  = 0;
      cancel_seen[c] = 0;
    end
    for (int sl = 0; sl < LBUF_SLOTS; sl++) begin
      slot_owner[sl]   = -1;
      slot_drained[sl] = 1'b0;
    end
    // knobs
    k_arready_pct = ($urandom_range(2) == 0) ? 100 : $urandom_range(90, 25);
    k_ar_stall    = $urandom_range(1);
    case ($urandom_range(
        2
    ))
      0: begin
        k_lat_min = 1;
        k_lat_max = 12;
      end
      1: begin
        k_lat_min = 10;
        k_lat_max = 60;
      end
      default: begin
        k_lat_min = 80;
        k_lat_max = 120;
      end
    endcase
    k_rgap_pct   = ($urandom_range(1) == 0) ? 0 : $urandom_range(50, 5);
    k_interleave = $urandom_range(1);
    k_err_pm     = $urandom_range(40, 5);
    k_read_pct   = ($urandom_range(1) == 0) ? 100 : $urandom_range(90, 30);
    k_issue_pct  = ($urandom_range(1) == 0) ? 100 : $urandom_range(90, 40);
    for (int c = 0; c < NUM_CH; c++) begin
      k_credit[c] = $urandom_range(1) ? LBUF_SLOTS : $urandom_range(LBUF_SLOTS / 2, 2);
    end
    k_active           = '0;
    k_lat              = '0;
    n_act              = (NUM_CH > 6) ? 6 : NUM_CH;
    k_active[NUM_CH-1] = 1'b1;
    while ($countones(k_active) < n_act) k_active[$urandom_range(NUM_CH-1)] = 1'b1;
    if ($urandom_range(3) != 0) begin
      int c;
      do c = $urandom_range(NUM_CH - 1); while (!k_active[c]);
      k_lat[c] = 1'b1;
    end
    $display("tb_lbuf: %s, channels %b, latency class %b, credits %p", CFG_NAME, k_active, k_lat,
             k_credit);
    $display("tb_lbuf: ARREADY %0d%% stalls %0b, latency %0d..%0d, R gaps %0d%%, interleave %0b",
             k_arready_pct, k_ar_stall, k_lat_min, k_lat_max, k_rgap_pct, k_interleave);
    $display("tb_lbuf: errors %0d per mille, consumer %0d%%, issue %0d%%", k_err_pm, k_read_pct,
             k_issue_pct);
    wait_cycles(8);
    rst_n          = 1'b1;
    last_event_cyc = cyc;
    wait_cycles(4);
    room0 = rd_sched_room;
    check_reset_state("after reset", 0);
    seq_stop = 1'b0;
    // phase 1: traffic with drains
    fork
      wait_cycles(RUN1_CYC);
      drains(DRAINS, RUN1_CYC);
    join
    // phase 2: consumer stalled while reads are outstanding
    cons_stall = 1'b1;
    fork
      begin
        wait_cycles(STALL_CYC);
        cons_stall = 1'b0;
      end
      drains(1, STALL_CYC);
    join
    $display("tb_lbuf: consumer stall of %0d cycles done, %0d slots free", STALL_CYC,
             lbuf_sched_slots.free_bulk + lbuf_sched_slots.free_lat);
    // phase 3: drains while the channel's commands wait behind a stalled ARREADY
    repeat (HOLD_DRAINS) ar_hold_drain();
    $display("tb_lbuf: %0d commands cancelled by drains, %0d dead packet entries removed",
             n_cancel, n_dead_pops);
    // phase 4: more traffic, then the end of traffic
    wait_cycles(RUN2_CYC);
    end_traffic("after random traffic", room0);
    // phase 5: one long bulk packet with the consumer stalled takes the head reserve
    reserve_phase();
    end_traffic("after the reserve phase", room0);
    $display("tb_lbuf: %0d commands (%0d null, %0d keyhole), %0d ARs, %0d slots and %0d beats",
             n_issued, n_null, n_fixed, n_ar, n_slots_read, n_beats_read);
    $display("%s", $sformatf({"tb_lbuf: %0d slots with a failing code, %0d later failing",
                              " beats of another code, %0d drains (%0d pops sent while",
                              " draining), %0d outstanding at most"}, n_err_slots, n_multi_err,
                               n_drains, n_ignored_pops, max_outstanding));
    $display("%s", $sformatf({"tb_lbuf: %0d status comparisons, %0d bursts on the head",
                              " reserve, %0d on the latency reserve"}, n_status_checks, n_head_res,
                               n_lat_res));
    // a run that exercised nothing cannot pass
    if (n_beats_read == 0 || n_null == 0 || n_fixed == 0 || n_err_slots == 0 ||
        n_multi_err == 0 || n_drains != DRAINS + 1 + HOLD_DRAINS || n_status_checks == 0 ||
        n_cancel == 0 || n_dead_pops == 0) begin
      fail({
           "the run did not exercise beats, null bursts, keyholes, errors, drains, cancels",
           " and status"
           });
    end
    finish_test();
  end

  initial begin : watchdog
    repeat (WATCHDOG_CYC) @(posedge clk);
    fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYC));
    finish_test();
  end

endmodule
