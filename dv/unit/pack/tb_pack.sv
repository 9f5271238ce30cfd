// tb_pack: self-checking unit bench of the packer (ut_pack), egress instance (COPY = 0) or,
// with +UT_PACK_COPY, copy instance (COPY = 1): the bulk copy lane's (read enable from the
// landing-buffer model, low at random; no latency-class slot) or, with +UT_PACK_CL too, the
// latency copy lane's (every slot latency class, read as its beats land; read enable high).
// Both instances are built; the one not under test gets no packet and must stay idle (no
// read, pop, beat or busy bit). Latency-class slots are read as their beats land, the egress
// instance's bulk slots so only in a read stream (tb_pack_lbuf: cut-through); the bulk copy
// lane's slots once ready.
// tb_pack_lbuf plays the landing buffer and the sequencer (posts the bursts of accepted
// descriptors, packet orders, head look-up with the bank rotation, bank phase, read data,
// pops, drain frees, seq_pack_idle), tb_pack_sink the output port (random ready with
// stalls, beat-by-beat comparison with the byte-queue model of tb_pack_pkg). This module
// drives the channel commands and accepts descriptors as the sequencer would: a descriptor
// becomes its bursts, split at the burst length limit and at row ends; keyhole descriptors
// give FIXED slots from lane 0. The packer may read a beat only in its bank's phase and
// must pop a packet's entry as soon as the head shows its pkt_last slot (tb_pack_lbuf).
// Phases, egress: every first lane with lengths of 1 byte to several beats; gather packets
// of 1 to PREFETCH descriptors at every lane; random traffic on several channels with a
// latency-class channel, read error codes, early-error descriptors (null slots), halts
// between descriptor acceptances (closing beat) and drains (half of them of the current
// packet, the others preferably of a channel with entries queued behind another packet),
// with one output stall of LONG_STALL cycles; throughput with the ready high and the data
// ready (cycles from first to last beat, a case with an output stall of TPUT_STALL cycles
// that must cost exactly that, idle cycles between packets); the end (nothing missing, busy
// clear, orders empty). Copy: each copy descriptor is one packet (pkt_first on its first
// burst, pkt_last and desc_last on its last); every first lane; 3-D descriptors (planes of
// rows) at every lane; random traffic of copy descriptors (3-D rows, keyhole sources,
// unaligned, read error codes on some bursts, a latency-class channel in the same order)
// with halts at descriptor boundaries, drains and the long output stall; throughput; the
// end. In both modes every beat's err (the read code of its last byte's descriptor, from
// the failing beat of a slot on; the slot's failing beat is drawn at random) and err_lane
// (its first lane) are checked; some seeds add random output stalls of thousands of
// cycles.
// Knobs come from the seed (+UT_SEED). Ends with one line "RESULT: PASS pack" (with
// "(copy instance)" for the copy instance) or "RESULT: FAIL pack: <reason>"; a cycle
// watchdog fails a hung run.
module tb_pack;
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import tb_pack_pkg::*;

  localparam time HALF = 1ns;
  localparam int WATCHDOG_CYC = 600000;
  localparam int RUN_CYC = 60000;  // random traffic
  localparam int HALTS = 10;
  localparam int DRAINS = 8;
  localparam int PEND_MAX = 24;  // bursts a channel keeps accepted ahead of posting
  localparam int QUIET_WAIT = 40000;  // cycles for a channel to finish its work
  localparam int SEEK_WAIT = 3000;  // cycles a command waits for a suitable moment
  localparam int TPUT_BYTES = 65536;  // throughput transfer
  localparam int B2B_PKTS = 8;  // back-to-back packets of the gap measure
  // idle stream cycles between packets of whole slots of LBUF_BANKS beats whose entry is
  // popped before their end (specification: packer, pipeline and latency)
  localparam int MAX_IDLE_B2B = 0;
  localparam int LONG_STALL = 3000;  // cycles of the long output stall in the random traffic
  localparam int TPUT_STALL = 100;  // cycles of the output stall in a throughput case
  localparam int DEAD_STALL = 1000;  // cycles of the output stall in the dead-entry case

  typedef struct {
    int unsigned lane;     // lane of the first byte
    int unsigned len;      // bytes per row
    int unsigned rows;     // rows per plane
    int unsigned stride;   // row pitch in bytes, at least len
    int unsigned planes;   // planes (3-D descriptors)
    int unsigned pstride;  // plane pitch in bytes, at least rows x stride
    bit          fixed;    // keyhole source
    bit          early;    // early error: no bus access
  } dspec_t;

  logic clk = 1'b0;
  logic rst_n;
  logic [NUM_CH-1:0] k_active;
  logic [NUM_CH-1:0] k_lat;
  int unsigned k_pkt_pct;
  int unsigned k_early_pm;
  int unsigned k_fixed_pct;
  bit traffic_on;
  int unsigned drain_epoch[NUM_CH];
  int halt_after[NUM_CH];  // descriptor after which a halt cuts
  int unsigned n_halts;
  int unsigned n_drain_cur;
  int unsigned seed;
  int unsigned land_max0;  // k_land_max of the run before the throughput phase

  always #(HALF) clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // ---------------------------------------------------------------- DUT signals
  chan_cmd_t  [ NUM_CH-1:0] ctl_all_cmd;
  logic       [ NUM_CH-1:0] seq_pack_idle;
  pkt_head_t                lbuf_pack_pkt;
  pkt_head_t                lbuf_pack_lat_pkt;
  logic                     pack_lbuf_pkt_pop;
  logic                     pack_lbuf_lat_pkt_pop;
  logic       [   CH_W-1:0] pack_lbuf_chan;
  slot_head_t               lbuf_pack_head;
  logic                     pack_lbuf_rd_req;
  logic                     pack_lbuf_rd_valid;
  lbuf_rd_t                 pack_lbuf_rd;
  logic                     lbuf_pack_rdata_valid;
  logic       [ DATA_W-1:0] lbuf_pack_rdata;
  logic                     pack_lbuf_pop_valid;
  logic       [   CH_W-1:0] pack_lbuf_pop_chan;
  logic                     pack_egr_valid;
  logic                     egr_pack_ready;
  pkt_beat_t                pack_egr_beat;
  logic       [ NUM_CH-1:0] pack_ctl_busy;
  logic       [LBANK_W-1:0] lbuf_pack_rd_bank;
  logic                     lbuf_pack_rd_en;
  // the two instances: egress (eg_*) and copy (cp_*); the one under test is muxed to the
  // bench, the other gets no packet
  pkt_head_t                eg_pkt;
  pkt_head_t                eg_lat_pkt;
  logic                     eg_rdata_valid;
  logic                     eg_ready;
  logic                     eg_pkt_pop;
  logic                     eg_lat_pkt_pop;
  logic       [   CH_W-1:0] eg_chan;
  logic                     eg_rd_req;
  logic                     eg_rd_valid;
  lbuf_rd_t                 eg_rd;
  logic                     eg_pop_valid;
  logic       [   CH_W-1:0] eg_pop_chan;
  logic                     eg_valid;
  pkt_beat_t                eg_beat;
  logic       [ NUM_CH-1:0] eg_busy;
  pkt_head_t                cp_pkt;
  logic                     cp_rdata_valid;
  logic                     cp_ready;
  logic                     cp_pkt_pop;
  logic                     cp_lat_pkt_pop;  // not connected in the design
  logic       [   CH_W-1:0] cp_chan;
  logic                     cp_rd_req;
  logic                     cp_rd_valid;
  lbuf_rd_t                 cp_rd;
  logic                     cp_pop_valid;
  logic       [   CH_W-1:0] cp_pop_chan;
  logic                     cp_valid;
  pkt_beat_t                cp_beat;
  logic       [ NUM_CH-1:0] cp_busy;

  initial copy_mode = $test$plusargs("UT_PACK_COPY");
  initial cl_lane = $test$plusargs("UT_PACK_COPY") && $test$plusargs("UT_PACK_CL");

  always_comb begin
    eg_pkt                = copy_mode ? '0 : lbuf_pack_pkt;
    eg_lat_pkt            = copy_mode ? '0 : lbuf_pack_lat_pkt;
    eg_rdata_valid        = !copy_mode && lbuf_pack_rdata_valid;
    eg_ready              = !copy_mode && egr_pack_ready;
    cp_pkt                = copy_mode ? lbuf_pack_pkt : '0;
    cp_rdata_valid        = copy_mode && lbuf_pack_rdata_valid;
    cp_ready              = copy_mode && egr_pack_ready;
    pack_lbuf_pkt_pop     = copy_mode ? cp_pkt_pop : eg_pkt_pop;
    pack_lbuf_lat_pkt_pop = copy_mode ? 1'b0 : eg_lat_pkt_pop;
    pack_lbuf_chan        = copy_mode ? cp_chan : eg_chan;
    pack_lbuf_rd_req      = copy_mode ? cp_rd_req : eg_rd_req;
    pack_lbuf_rd_valid    = copy_mode ? cp_rd_valid : eg_rd_valid;
    pack_lbuf_rd          = copy_mode ? cp_rd : eg_rd;
    pack_lbuf_pop_valid   = copy_mode ? cp_pop_valid : eg_pop_valid;
    pack_lbuf_pop_chan    = copy_mode ? cp_pop_chan : eg_pop_chan;
    pack_egr_valid        = copy_mode ? cp_valid : eg_valid;
    pack_egr_beat         = copy_mode ? cp_beat : eg_beat;
    pack_ctl_busy         = copy_mode ? cp_busy : eg_busy;
  end

  // the instance not under test stays idle
  always @(posedge clk) begin
    if (rst_n) begin
      if (copy_mode ? (eg_pkt_pop || eg_lat_pkt_pop || eg_rd_valid || eg_pop_valid || eg_valid ||
                       eg_busy != '0) :
          (cp_pkt_pop || cp_rd_valid || cp_pop_valid || cp_valid || cp_busy != '0)) begin
        fail($sformatf("the %s instance, not under test, is not idle", copy_mode ? "egress" : "copy"
             ));
      end
      if (cp_lat_pkt_pop) fail("the copy instance pops the latency-class order");
    end
  end

  // channel commands, registered
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      ctl_all_cmd[c].accept     <= !halt_on[c] && !drain_flag[c];
      ctl_all_cmd[c].halt       <= halt_on[c];
      ctl_all_cmd[c].drain      <= drain_flag[c];
      ctl_all_cmd[c].ring_reset <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- units under test
  ut_pack #(
      .COPY(1'b0)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_cmd          (ctl_all_cmd),
      .seq_pack_idle        (seq_pack_idle),
      .lbuf_pack_pkt        (eg_pkt),
      .lbuf_pack_lat_pkt    (eg_lat_pkt),
      .pack_lbuf_pkt_pop    (eg_pkt_pop),
      .pack_lbuf_lat_pkt_pop(eg_lat_pkt_pop),
      .pack_lbuf_chan       (eg_chan),
      .lbuf_pack_head       (lbuf_pack_head),
      .lbuf_pack_rd_bank    (lbuf_pack_rd_bank),
      .lbuf_pack_rd_en      (1'b1),
      .pack_lbuf_rd_req     (eg_rd_req),
      .pack_lbuf_rd_valid   (eg_rd_valid),
      .pack_lbuf_rd         (eg_rd),
      .lbuf_pack_rdata_valid(eg_rdata_valid),
      .lbuf_pack_rdata      (lbuf_pack_rdata),
      .lbuf_pack_rdata_ue   (1'b0),
      .pack_lbuf_pop_valid  (eg_pop_valid),
      .pack_lbuf_pop_chan   (eg_pop_chan),
      .pack_egr_valid       (eg_valid),
      .egr_pack_ready       (eg_ready),
      .pack_egr_beat        (eg_beat),
      .pack_ctl_busy        (eg_busy)
  );

  // copy instance, wired as the design wires it: no latency-class order, its pop open
  ut_pack #(
      .COPY(1'b1)
  ) u_dut_cp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_cmd          (ctl_all_cmd),
      .seq_pack_idle        (seq_pack_idle),
      .lbuf_pack_pkt        (cp_pkt),
      .lbuf_pack_lat_pkt    ('0),
      .pack_lbuf_pkt_pop    (cp_pkt_pop),
      .pack_lbuf_lat_pkt_pop(cp_lat_pkt_pop),
      .pack_lbuf_chan       (cp_chan),
      .lbuf_pack_head       (lbuf_pack_head),
      .lbuf_pack_rd_bank    (lbuf_pack_rd_bank),
      .lbuf_pack_rd_en      (lbuf_pack_rd_en),
      .pack_lbuf_rd_req     (cp_rd_req),
      .pack_lbuf_rd_valid   (cp_rd_valid),
      .pack_lbuf_rd         (cp_rd),
      .lbuf_pack_rdata_valid(cp_rdata_valid),
      .lbuf_pack_rdata      (lbuf_pack_rdata),
      .lbuf_pack_rdata_ue   (1'b0),
      .pack_lbuf_pop_valid  (cp_pop_valid),
      .pack_lbuf_pop_chan   (cp_pop_chan),
      .pack_egr_valid       (cp_valid),
      .egr_pack_ready       (cp_ready),
      .pack_egr_beat        (cp_beat),
      .pack_ctl_busy        (cp_busy)
  );

  // ---------------------------------------------------------------- bench components
  tb_pack_lbuf u_lbuf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_cmd          (ctl_all_cmd),
      .seq_pack_idle        (seq_pack_idle),
      .lbuf_pack_pkt        (lbuf_pack_pkt),
      .lbuf_pack_lat_pkt    (lbuf_pack_lat_pkt),
      .pack_lbuf_pkt_pop    (pack_lbuf_pkt_pop),
      .pack_lbuf_lat_pkt_pop(pack_lbuf_lat_pkt_pop),
      .pack_lbuf_chan       (pack_lbuf_chan),
      .lbuf_pack_head       (lbuf_pack_head),
      .pack_lbuf_rd_req     (pack_lbuf_rd_req),
      .pack_lbuf_rd_valid   (pack_lbuf_rd_valid),
      .pack_lbuf_rd         (pack_lbuf_rd),
      .lbuf_pack_rdata_valid(lbuf_pack_rdata_valid),
      .lbuf_pack_rdata      (lbuf_pack_rdata),
      .pack_lbuf_pop_valid  (pack_lbuf_pop_valid),
      .pack_lbuf_pop_chan   (pack_lbuf_pop_chan),
      .lbuf_pack_rd_bank    (lbuf_pack_rd_bank),
      .lbuf_pack_rd_en      (lbuf_pack_rd_en)
  );

  tb_pack_sink u_sink (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_all_cmd   (ctl_all_cmd),
      .pack_egr_valid(pack_egr_valid),
      .egr_pack_ready(egr_pack_ready),
      .pack_egr_beat (pack_egr_beat),
      .pack_ctl_busy (pack_ctl_busy)
  );

  // ---------------------------------------------------------------- reporting
  task automatic finish_test();
    if (err_count == 0) begin
      if (copy_mode) $display("RESULT: PASS pack (copy instance)");
      else $display("RESULT: PASS pack");
      $finish;
      return;
    end
    $display("RESULT: FAIL pack: %0d errors, first at %s", err_count, first_err);
    $fatal(1, "pack unit bench failed");
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // ---------------------------------------------------------------- descriptor acceptance
  function automatic err_e rand_err();
    if ($urandom_range(999) >= k_err_pm) return ERR_OK;
    return $urandom_range(1) ? ERR_RD_SLAVE : ERR_RD_DECODE;
  endfunction

  // Bursts of one descriptor into pend_q[c]: split at the burst length limit (which
  // divides 4 KB) and at row ends; a keyhole row is packed from lane 0.
  task automatic push_desc(input int c, input int unsigned id, input dspec_t d, inout bit opened,
                           input bit eop);
    burst_t      b;
    longint      addr;
    int unsigned rem;
    int unsigned n;
    int unsigned lim;
    int unsigned lane;
    lim = k_blim * DATA_BYTES;
    if (d.planes > 1) n_planes++;
    for (int unsigned r = 0; r < d.rows * d.planes; r++) begin
      addr = 64'(d.lane) + 64'(r % d.rows) * 64'(d.stride) + 64'(r / d.rows) * 64'(d.pstride);
      rem  = d.len;
      while (rem > 0) begin
        if (d.fixed) begin
          lane = 0;
          n    = (rem < lim) ? rem : lim;
        end else begin
          lane = int'(addr % DATA_BYTES);
          n    = lim - int'(addr % lim);
          if (rem < n) n = rem;
        end
        b                 = '{pkt_id: id, meta: '0, data: '0, land_dly: 0};
        b.meta.chan       = CH_W'(c);
        b.meta.first_lane = LANE_W'(lane);
        b.meta.bytes      = BBYTES_W'(n);
        b.meta.fixed      = d.fixed;
        b.meta.lat        = copy_mode ? cl_lane : k_lat[c];
        b.meta.pkt_first  = !opened;
        b.meta.err        = rand_err();
        if (b.meta.err != ERR_OK)
          b.meta.err_beat = BEAT_W'($urandom_range(slot_beats(lane, n) - 1));
        addr += n;
        rem -= n;
        b.meta.desc_last = (rem == 0) && (r == d.rows * d.planes - 1);
        b.meta.pkt_last  = b.meta.desc_last && eop;
        for (int k = 0; k < BURST_BEATS; k++) b.data[k] = rand_word();
        b.land_dly = (k_land_max == 0) ? 0 : $urandom_range(k_land_max);
        pend_q[c].push_back(b);
        opened = 1'b1;
      end
    end
  endtask

  task automatic push_null(input int c, input int unsigned id);
    burst_t b;
    b               = '{pkt_id: id, meta: '0, data: '0, land_dly: 0};
    b.meta.chan     = CH_W'(c);
    b.meta.lat      = copy_mode ? cl_lane : k_lat[c];
    b.meta.pkt_last = 1'b1;
    b.meta.err      = ERR_OK;
    pend_q[c].push_back(b);
  endtask

  // Accept the descriptors of one packet, with random gaps between acceptances when gaps is
  // set. A halt request stops acceptance at a descriptor boundary (the packet is cut and
  // must be closed); a drain abandons the packet.
  task automatic send_packet(input int c, input dspec_t ds[$], input bit gaps);
    int unsigned id;
    int unsigned epoch;
    int unsigned with_slots;
    bit          opened;
    id         = next_pkt_id++;
    epoch      = drain_epoch[c];
    opened     = 1'b0;
    with_slots = 0;
    in_pkt[c]  = 1'b1;
    foreach (ds[i]) begin
      if (gaps && k_gap_max > 0) wait_cycles($urandom_range(k_gap_max));
      while (pend_q[c].size() > PEND_MAX && !drain_flag[c]) @(negedge clk);
      if (drain_flag[c] || drain_epoch[c] != epoch) break;
      if (i == 0 && halt_req[c]) begin
        halt_on[c] = 1'b1;
        break;
      end
      if (ds[i].early) begin
        if (i == ds.size() - 1 && opened) push_null(c, id);
      end else begin
        push_desc(c, id, ds[i], opened, i == ds.size() - 1);
        with_slots++;
      end
      // a halt stops acceptance after this descriptor, whose bursts are still to be posted:
      // the last one is held back until the channel's posted slots are consumed and some
      // cycles more, so the packer must wait for the sequencer's idle to close the packet
      if (i < ds.size() - 1 && (halt_req[c] || i == halt_after[c])) begin
        halt_on[c] = 1'b1;
        if (opened) trunc_pending[c] = int'(id);
        hold_left[c] = $urandom_range(40, 4);
        if ($test$plusargs("UT_DEBUG")) begin
          $display("debug %0d: channel %0d packet %0d cut after descriptor %0d, %0d bursts held",
                   cyc, c, id, i, pend_q[c].size());
        end
        break;
      end
    end
    if (opened) gather_seen[with_slots] = 1'b1;
    in_pkt[c] = 1'b0;
  endtask

  function automatic dspec_t rand_desc(input bit allow_early);
    dspec_t d;
    int     r;
    d.lane   = ($urandom_range(3) == 0) ? 0 : $urandom_range(DATA_BYTES - 1);
    d.rows   = 1;
    d.planes = 1;
    d.fixed  = $urandom_range(99) < k_fixed_pct;
    // a copy descriptor with an early code takes no burst: it never reaches the packer
    d.early  = allow_early && !copy_mode && ($urandom_range(999) < k_early_pm);
    r        = $urandom_range(99);
    if (r < 30) d.len = $urandom_range(DATA_BYTES, 1);
    else if (r < 40) d.len = $urandom_range(3, 1);
    else if (r < 65) d.len = $urandom_range(4 * DATA_BYTES, DATA_BYTES);
    else if (r < 80) d.len = $urandom_range(3 * BURST_BYTES, BURST_BYTES / 2);
    else if (r < 90) d.len = DATA_BYTES * $urandom_range(4, 1) - d.lane;
    else begin
      d.len  = $urandom_range(2 * DATA_BYTES, 1);
      d.rows = $urandom_range(3, 2);
    end
    // copy descriptors: 3-D (planes of rows) in a tenth
    if (copy_mode && $urandom_range(9) == 0) begin
      d.len    = $urandom_range(2 * DATA_BYTES, 1);
      d.rows   = $urandom_range(3, 1);
      d.planes = $urandom_range(3, 2);
    end
    if (d.fixed) d.lane = 0;
    d.stride  = d.len + $urandom_range(2 * DATA_BYTES);
    d.pstride = d.rows * d.stride + $urandom_range(3 * DATA_BYTES);
    return d;
  endfunction

  task automatic rand_packet(input int c);
    dspec_t ds[$];
    int     n;
    n = copy_mode ? 1 : $urandom_range(PREFETCH, 1);
    for (int i = 0; i < n; i++) ds.push_back(rand_desc(1'b1));
    send_packet(c, ds, 1'b1);
  endtask

  // Traffic of one channel while traffic_on is set; a halt request stops it.
  task automatic sender(input int c);
    forever begin
      @(negedge clk);
      if (halt_req[c]) halt_on[c] = 1'b1;
      if (halt_on[c]) continue;
      if (!traffic_on || !k_active[c] || drain_flag[c]) continue;
      if (halt_after[c] >= 0 && !copy_mode) begin
        // the packet a halt cuts after descriptor halt_after[c]
        dspec_t ds[$];
        int     n;
        n = $urandom_range(PREFETCH, halt_after[c] + 2);
        for (int i = 0; i < n; i++) ds.push_back(rand_desc(i > 0));
        // the cut descriptor has several bursts: the last one is held back
        ds[halt_after[c]].early = 1'b0;
        ds[halt_after[c]].rows  = 1;
        ds[halt_after[c]].len   = k_blim * DATA_BYTES + $urandom_range(2 * DATA_BYTES, 1);
        send_packet(c, ds, 1'b1);
        continue;
      end
      // latency-class traffic is light: one packet at a time, at a tenth of the rate
      if (k_lat[c] && (exp_pkts[c].size() != 0 || $urandom_range(9) != 0)) continue;
      if ($urandom_range(99) >= k_pkt_pct) continue;
      rand_packet(c);
    end
  endtask

  // ---------------------------------------------------------------- channel state
  function automatic bit chan_quiet(input int c);
    return pend_q[c].size() == 0 && list_q[c].size() == 0 && exp_pkts[c].size() == 0 &&
        count_chan(bulk_q, c) == 0 && count_chan(lat_q, c) == 0 && !pack_ctl_busy[c] &&
        !(u_lbuf.alloc_valid && u_lbuf.alloc_chan == c) && trunc_pending[c] < 0 && !in_pkt[c];
  endfunction

  task automatic dump_chan(input int c);
    $display("  channel %0d: pending %0d, slots %0d, expected packets %0d, entries %0d+%0d,", c,
             pend_q[c].size(), list_q[c].size(), exp_pkts[c].size(), count_chan(bulk_q, c),
             count_chan(lat_q, c));
    $display("  busy %0b, halt %0b, drain %0b, idle %0b, truncation %0d, packer channel %0d",
             pack_ctl_busy[c], halt_on[c], drain_flag[c], seq_pack_idle[c], trunc_pending[c],
             pack_lbuf_chan);
    $display("  current packet %0d (%0d), bulk order %p, latency order %p", u_lbuf.cur_id,
             u_lbuf.cur_pkt(), bulk_q, lat_q);
    if (exp_pkts[c].size() > 0) begin
      $display("  oldest expected packet %0d: %0d of %0d bytes sent, end known %0b",
               exp_pkts[c][0].id, sent[c] - exp_pkts[c][0].start, exp_pkts[c][0].size,
               exp_pkts[c][0].final_cyc >= 0);
    end
  endtask

  task automatic wait_quiet(input int c, input string what);
    int n;
    n = 0;
    while (!chan_quiet(
        c
    ) && n < QUIET_WAIT) begin
      @(negedge clk);
      n++;
    end
    if (!chan_quiet(c)) begin
      fail($sformatf("%s: channel %0d not done after %0d cycles", what, c, QUIET_WAIT));
      for (int i = 0; i < NUM_CH; i++) if (k_active[i]) dump_chan(i);
    end
  endtask

  task automatic wait_all_quiet(input string what);
    for (int c = 0; c < NUM_CH; c++) wait_quiet(c, what);
  endtask

  // Halt channel c: acceptance stops at its next descriptor boundary, the accepted work
  // finishes, an open packet is closed; then the channel runs again.
  task automatic halt_chan(input int c, input bit mid);
    int n;
    if (mid) halt_after[c] = $urandom_range(PREFETCH - 2);
    else halt_req[c] = 1'b1;
    n = 0;
    while (!halt_on[c] && n < QUIET_WAIT) begin
      @(negedge clk);
      n++;
    end
    wait_quiet(c, "halt");
    n_halts++;
    halt_req[c]   = 1'b0;
    halt_after[c] = -1;
    halt_on[c]    = 1'b0;
  endtask

  // Drain channel c: nothing more of it is sent, its entries are dropped; then it runs again.
  task automatic drain_chan(input int c);
    int cp;
    cp = u_lbuf.cur_pkt();
    if (cp >= 0 && ents.exists(cp) && ents[cp].chan == c) n_drain_cur++;
    drain_flag[c] = 1'b1;
    drain_epoch[c]++;
    n_drains++;
    wait_quiet(c, "drain");
    drain_flag[c] = 1'b0;
  endtask

  // Pick a channel for a command: the current packet's channel when cur is set and there
  // is one with beats already sent, else an active channel with order entries queued behind
  // another channel's packet, or (after a while) one inside a packet, else any.
  task automatic pick_chan(input bit cur, output int c);
    int n;
    int cp;
    n = 0;
    c = -1;
    while (c < 0 && n < SEEK_WAIT) begin
      cp = u_lbuf.cur_pkt();
      if (cur && cp >= 0 && ents.exists(
              cp
          ) && exp_pkts[ents[cp].chan].size() > 0 && exp_pkts[ents[cp].chan][0].beats > 0) begin
        c = ents[cp].chan;
      end else if (!cur) begin
        int i;
        i = $urandom_range(NUM_CH - 1);
        // best a channel with entries queued behind another channel's packet (they die),
        // else one inside a packet
        if (k_active[i] && (count_chan(
                bulk_q, i
            ) + count_chan(
                lat_q, i
            )) > 0 && !(cp >= 0 && ents.exists(
                cp
            ) && ents[cp].chan == i)) begin
          c = i;
        end else if (k_active[i] && in_pkt[i] && n >= SEEK_WAIT / 2) begin
          c = i;
        end
      end
      if (c < 0) @(negedge clk);
      n++;
    end
    if (c < 0) begin
      do c = $urandom_range(NUM_CH - 1); while (!k_active[c]);
    end
  endtask

  task automatic commands(input int span);
    int c;
    int n_h;
    int n_d;
    n_h = 0;
    n_d = 0;
    while (n_h < HALTS || n_d < DRAINS) begin
      wait_cycles($urandom_range(span / (HALTS + DRAINS), span / (4 * (HALTS + DRAINS))));
      if (n_d < DRAINS && (n_h >= HALTS || $urandom_range(1))) begin
        pick_chan(n_d % 2 == 0, c);
        drain_chan(c);
        n_d++;
      end else begin
        pick_chan(1'b0, c);
        // a copy packet is one descriptor: halts come at descriptor boundaries only
        halt_chan(c, n_h % 2 == 0 && !copy_mode);
        n_h++;
      end
    end
  endtask

  // ---------------------------------------------------------------- directed phases
  // Single-descriptor packets at every first lane, 1 byte to several beats.
  task automatic lanes_phase();
    int unsigned lens[$];
    dspec_t      d;
    int          c;
    for (int unsigned lane = 0; lane < DATA_BYTES; lane++) begin
      lens = '{
          1,
          DATA_BYTES - lane,
          DATA_BYTES,
          DATA_BYTES + 1,
          3 * DATA_BYTES + 5,
          BURST_BYTES - lane + 3
      };
      foreach (lens[i]) begin
        dspec_t ds[$];
        do c = $urandom_range(NUM_CH - 1); while (!k_active[c]);
        d = '{
            lane: lane,
            len: lens[i],
            rows: 1,
            stride: lens[i],
            planes: 1,
            pstride: 0,
            fixed: 1'b0,
            early: 1'b0
        };
        ds.push_back(d);
        send_packet(c, ds, 1'b0);
      end
    end
    wait_all_quiet("lane phase");
  endtask

  // Gather packets: the first descriptor at every lane, then up to PREFETCH - 1 more of
  // random geometry, some of 1 to 3 bytes so that a beat ends several descriptors.
  task automatic gather_phase();
    int c;
    for (int unsigned lane = 0; lane < DATA_BYTES; lane++) begin
      for (int n = 1; n <= PREFETCH; n++) begin
        dspec_t ds[$];
        dspec_t d;
        do c = $urandom_range(NUM_CH - 1); while (!k_active[c]);
        d      = rand_desc(1'b0);
        d.lane = d.fixed ? 0 : lane;
        ds.push_back(d);
        for (int i = 1; i < n; i++) begin
          d = rand_desc(1'b0);
          if ($urandom_range(2) == 0) d.len = $urandom_range(3, 1);
          ds.push_back(d);
        end
        send_packet(c, ds, 1'b0);
      end
    end
    wait_all_quiet("gather phase");
  endtask

  // Copy descriptors of 2 or 3 planes of 1 to 3 rows at every first lane, some of them with
  // a keyhole source.
  task automatic plane_phase();
    int c;
    for (int unsigned lane = 0; lane < DATA_BYTES; lane++) begin
      for (int n = 0; n < 2; n++) begin
        dspec_t ds[$];
        dspec_t d;
        do c = $urandom_range(NUM_CH - 1); while (!k_active[c]);
        d = rand_desc(1'b0);
        d.len = (n == 0) ? $urandom_range(2 * DATA_BYTES, 1) : $urandom_range(3 * BURST_BYTES, 1);
        d.rows = $urandom_range(3, 1);
        d.planes = $urandom_range(3, 2);
        d.fixed = $urandom_range(4) == 0;
        d.lane = d.fixed ? 0 : lane;
        d.stride = d.len + $urandom_range(2 * DATA_BYTES);
        d.pstride = d.rows * d.stride + $urandom_range(3 * DATA_BYTES);
        ds.push_back(d);
        send_packet(c, ds, 1'b0);
      end
    end
    wait_all_quiet("plane phase");
  endtask

  // Slots of a packet as (first lane, bytes, descriptor end), split as push_desc does.
  function automatic void pkt_slots(input dspec_t ds[$], output int unsigned lanes[$],
                                    output int unsigned nbytes[$], output bit dlast[$]);
    longint      addr;
    int unsigned rem;
    int unsigned n;
    int unsigned lim;
    lim = k_blim * DATA_BYTES;
    foreach (ds[i]) begin
      for (int unsigned r = 0; r < ds[i].rows * ds[i].planes; r++) begin
        addr = 64'(ds[i].lane) + 64'(r % ds[i].rows) * 64'(ds[i].stride) +
            64'(r / ds[i].rows) * 64'(ds[i].pstride);
        rem = ds[i].len;
        while (rem > 0) begin
          if (ds[i].fixed) begin
            lanes.push_back(0);
            n = (rem < lim) ? rem : lim;
          end else begin
            lanes.push_back(int'(addr % DATA_BYTES));
            n = lim - int'(addr % lim);
            if (rem < n) n = rem;
          end
          nbytes.push_back(n);
          addr += n;
          rem -= n;
          dlast.push_back(rem == 0 && r == ds[i].rows * ds[i].planes - 1);
        end
      end
    end
  endfunction

  // Cycles from the first to the last packed beat of a packet when the packer issues one
  // operation per cycle (specification: egress packer, per-beat decisions): every beat read
  // is one operation, the flush after a packet end is one more.
  function automatic void pkt_shape(input dspec_t ds[$], output int unsigned beats,
                                    output int unsigned span);
    int unsigned lanes    [$];
    int unsigned nbytes   [$];
    bit          dlast    [$];
    int unsigned f;
    int unsigned op;
    int          first_op;
    int          last_op;
    int unsigned lo;
    int unsigned hi;
    int unsigned nb;
    int unsigned n;
    bit          pend;
    bit          flush;
    pkt_slots(ds, lanes, nbytes, dlast);
    f        = 0;
    op       = 0;
    beats    = 0;
    first_op = -1;
    last_op  = -1;
    flush    = 1'b0;
    foreach (lanes[i]) begin
      nb = slot_beats(lanes[i], nbytes[i]);
      for (int unsigned k = 0; k < nb; k++) begin
        bit ends;
        bit pkt_end;
        beat_lanes(lanes[i], nbytes[i], k, lo, hi);
        n       = hi - lo + 1;
        ends    = dlast[i] && k == nb - 1;
        pkt_end = ends && i == lanes.size() - 1;
        pend    = 1'b0;
        if (f == DATA_BYTES) begin
          pend = 1'b1;
          f    = n;
          if (pkt_end) flush = 1'b1;
        end else if (f + n > DATA_BYTES) begin
          pend = 1'b1;
          f    = f + n - DATA_BYTES;
          if (pkt_end) flush = 1'b1;
        end else if (pkt_end || (f + n == DATA_BYTES && !ends)) begin
          pend = 1'b1;
          f    = 0;
        end else begin
          f = f + n;
        end
        if (pend) begin
          beats++;
          if (first_op < 0) first_op = op;
          last_op = op;
        end
        op++;
      end
    end
    if (flush) begin
      beats++;
      last_op = op;
    end
    span = last_op - first_op + 1;
  endfunction

  function automatic int find_done(input int unsigned id);
    foreach (done_q[i]) if (done_q[i].id == id) return i;
    return -1;
  endfunction

  // One packet with TREADY high and every slot ready on posting: the beats must leave at one
  // operation per cycle (pkt_shape); a single descriptor of one row sends one beat per
  // cycle, and no transfer exceeds its beats by more than 2 cycles (specification: latency
  // budgets and throughput) unless it has more than one row boundary.
  // With stall > 0 the output ready drops for stall cycles once half the beats are out: the
  // stall costs the stream exactly stall cycles (specification: packer, flow control).
  task automatic tput_case(input string name, input dspec_t ds[$], input int unsigned stall = 0);
    int unsigned id;
    int unsigned beats;
    int unsigned span_exp;
    int          i;
    longint      span;
    int unsigned out0;
    id = next_pkt_id;
    pkt_shape(ds, beats, span_exp);
    span_exp += stall;
    out0 = n_beats_out;
    fork
      send_packet(0, ds, 1'b0);
      if (stall > 0) begin
        while (n_beats_out < out0 + beats / 2) @(negedge clk);
        force_stall = stall;
      end
    join
    wait_quiet(0, name);
    i = find_done(id);
    if (i < 0) begin
      fail($sformatf("throughput %s: packet not completed", name));
      return;
    end
    span = done_q[i].last_cyc - done_q[i].first_cyc + 1;
    $display("tb_pack: throughput %s: %0d beats in %0d cycles (one operation per cycle: %0d)",
             name, done_q[i].beats, span, span_exp);
    if (done_q[i].beats != beats) begin
      fail($sformatf("throughput %s: %0d beats, expected %0d", name, done_q[i].beats, beats));
    end
    if (span > span_exp) begin
      fail($sformatf(
           "throughput %s: %0d beats took %0d cycles, %0d expected", name, beats, span, span_exp));
    end
    if (ds.size() == 1 && ds[0].rows == 1 && span_exp != beats + stall) begin
      fail($sformatf(
           "throughput %s: bench model gives %0d cycles for %0d beats", name, span_exp, beats));
    end
    if (span_exp > beats + stall + 2 && ds.size() * ds[0].rows <= 2) begin
      fail($sformatf(
           "throughput %s: bench model gives %0d cycles for %0d beats", name, span_exp, beats));
    end
  endtask

  task automatic tput_phase();
    dspec_t      ds  [$];
    dspec_t      d;
    int unsigned id0;
    int          i;
    int          j;
    k_ready_pct  = 100;
    k_rd_en_pct  = 100;
    k_stall_pm   = 0;
    k_long_pm    = 0;
    k_post_pct   = 100;
    k_land_max   = 0;
    k_err_pm     = 0;
    k_blim       = BURST_BEATS;
    k_trace_gaps = 1'b1;
    wait_cycles(4);
    d = '{
        lane: 0,
        len: TPUT_BYTES,
        rows: 1,
        stride: TPUT_BYTES,
        planes: 1,
        pstride: 0,
        fixed: 1'b0,
        early: 1'b0
    };
    ds = '{d};
    tput_case("aligned single descriptor", ds);
    d.lane = 5;
    ds     = '{d};
    tput_case("single descriptor at lane 5", ds);
    tput_case($sformatf("single descriptor at lane 5, output stall of %0d cycles", TPUT_STALL), ds,
              TPUT_STALL);
    d.lane = $urandom_range(DATA_BYTES - 1, 1);
    ds     = '{d};
    tput_case($sformatf("single descriptor at lane %0d", d.lane), ds);
    ds.delete();
    for (int k = 0; k < PREFETCH; k++) begin
      d = '{
          lane: $urandom_range(DATA_BYTES - 1, 1),
          len: TPUT_BYTES / PREFETCH - 3,
          rows: 1,
          stride: TPUT_BYTES,
          planes: 1,
          pstride: 0,
          fixed: 1'b0,
          early: 1'b0
      };
      ds.push_back(d);
    end
    if (!copy_mode) tput_case("unaligned gather", ds);
    d = '{
        lane: 3,
        len: TPUT_BYTES / 4 - 7,
        rows: 4,
        stride: TPUT_BYTES / 4 + 13,
        planes: 1,
        pstride: 0,
        fixed: 1'b0,
        early: 1'b0
    };
    ds = '{d};
    tput_case("four unaligned rows", ds);
    d = '{
        lane: 0,
        len: TPUT_BYTES,
        rows: 1,
        stride: 0,
        planes: 1,
        pstride: 0,
        fixed: 1'b1,
        early: 1'b0
    };
    ds = '{d};
    tput_case("keyhole", ds);
    // back-to-back aligned packets of whole beats: one idle cycle between packets
    id0 = next_pkt_id;
    for (int k = 0; k < B2B_PKTS; k++) begin
      d = '{
          lane: 0,
          len: 4 * DATA_BYTES,
          rows: 1,
          stride: 0,
          planes: 1,
          pstride: 0,
          fixed: 1'b0,
          early: 1'b0
      };
      ds = '{d};
      send_packet(0, ds, 1'b0);
    end
    wait_quiet(0, "back-to-back packets");
    for (int k = 1; k < B2B_PKTS; k++) begin
      i = find_done(id0 + k - 1);
      j = find_done(id0 + k);
      if (i < 0 || j < 0) begin
        fail("back-to-back packets: packet not completed");
      end else if (done_q[j].first_cyc - done_q[i].last_cyc - 1 > MAX_IDLE_B2B) begin
        fail($sformatf(
             "back-to-back packets %0d and %0d: %0d idle cycles, at most %0d",
             k - 1,
             k,
             done_q[j].first_cyc - done_q[i].last_cyc - 1,
             MAX_IDLE_B2B
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------- dead entries
  // The output stalls while channel a's long packet is current; channel b's packets queue
  // in their order behind it; b is drained: its entries die and the landing-buffer model
  // must hide and remove them (the packer never takes them). The drain is not one of the
  // DRAINS of the random traffic.
  task automatic dead_case();
    int          a;
    int          b;
    int          n;
    int unsigned d0;
    dspec_t      ds [$];
    dspec_t      d;
    do a = $urandom_range(NUM_CH - 1); while (!k_active[a] || k_lat[a]);
    do b = $urandom_range(NUM_CH - 1); while (!k_active[b] || b == a);
    d0          = n_dead_pops;
    force_stall = DEAD_STALL;
    d           = rand_desc(1'b0);
    d.len       = 4 * BURST_BYTES;
    d.rows      = 1;
    d.planes    = 1;
    ds          = '{d};
    send_packet(a, ds, 1'b0);
    n = 0;
    while (!(u_lbuf.cur_id >= 0 && ents.exists(
        u_lbuf.cur_id
    ) && ents[u_lbuf.cur_id].chan == a) && n < SEEK_WAIT) begin
      @(negedge clk);
      n++;
    end
    for (int k = 0; k < 2; k++) begin
      ds = '{rand_desc(1'b0)};
      send_packet(b, ds, 1'b0);
    end
    n = 0;
    while (count_chan(
        bulk_q, b
    ) + count_chan(
        lat_q, b
    ) == 0 && n < SEEK_WAIT) begin
      @(negedge clk);
      n++;
    end
    if (count_chan(bulk_q, b) + count_chan(lat_q, b) == 0) begin
      fail($sformatf("dead-entry case: no entry of channel %0d queued", b));
    end
    drain_flag[b] = 1'b1;
    drain_epoch[b]++;
    wait_quiet(b, "dead-entry case");
    drain_flag[b] = 1'b0;
    if (n_dead_pops == d0) fail($sformatf("dead-entry case: no entry of channel %0d removed", b));
    wait_quiet(a, "dead-entry case");
  endtask

  // ---------------------------------------------------------------- end checks
  task automatic end_checks(input string when);
    wait_all_quiet(when);
    wait_cycles(8);
    if (pack_ctl_busy != '0) fail($sformatf("%s: busy %b", when, pack_ctl_busy));
    if (pack_egr_valid) fail($sformatf("%s: a beat is offered", when));
    if (bulk_q.size() != 0 || lat_q.size() != 0) fail($sformatf("%s: packet orders", when));
    for (int c = 0; c < NUM_CH; c++) begin
      if (exp_bytes[c].size() != 0 || dend_q[c].size() != 0) begin
        fail($sformatf(
             "%s: channel %0d has %0d bytes and %0d descriptor ends not sent",
             when,
             c,
             exp_bytes[c].size(),
             dend_q[c].size()
             ));
      end
    end
    if (free_q.size() != LBUF_SLOTS) fail($sformatf("%s: %0d slots free", when, free_q.size()));
  endtask

  // ---------------------------------------------------------------- test sequence
  initial begin : main
    int n_act;
    int lc;
    rst_n        = 1'b0;
    k_trace_gaps = 1'b0;
    cyc          = 0;
    err_count    = 0;
    first_err    = "";
    next_pkt_id  = 1;
    traffic_on   = 1'b0;
    n_halts      = 0;
    force_stall  = 0;
    n_drain_cur  = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      halt_req[c]        = 1'b0;
      halt_on[c]         = 1'b0;
      drain_flag[c]      = 1'b0;
      trunc_pending[c]   = -1;
      hold_left[c]       = 0;
      halt_after[c]      = -1;
      in_pkt[c]          = 1'b0;
      posted[c]          = 0;
      sent[c]            = 0;
      last_link_cyc[c]   = -1;
      last_link_bytes[c] = 0;
      desc_code[c]       = ERR_OK;
      desc_num[c]        = 0;
      drain_epoch[c]     = 0;
    end
    for (int s = 0; s < LBUF_SLOTS; s++) begin
      free_q.push_back(s);
      slots[s].busy = 1'b0;
    end
    for (int i = 0; i < DATA_BYTES; i++) lane_seen[i] = 1'b0;
    for (int i = 0; i <= PREFETCH; i++) gather_seen[i] = 1'b0;
    // knobs
    k_ready_pct = ($urandom_range(2) == 0) ? 100 : $urandom_range(95, 30);
    k_stall_pm  = $urandom_range(1) ? 0 : $urandom_range(3, 1);
    k_long_pm   = $urandom_range(1) ? 0 : $urandom_range(8, 2);
    k_post_pct  = ($urandom_range(1) == 0) ? 100 : $urandom_range(90, 30);
    // slots ready at once in a third of the seeds, after a random landing time otherwise
    if (!$value$plusargs("UT_SEED=%d", seed)) seed = 0;
    k_land_max = (seed % 3 == 0) ? 0 : $urandom_range(24, 2);
    k_err_pm = $urandom_range(60, 10);
    k_blim = $urandom_range(1) ? BURST_BEATS : BURST_BEATS >> $urandom_range($clog2(BURST_BEATS));
    k_gap_max = ($urandom_range(1) == 0) ? 0 : $urandom_range(40, 1);
    k_pkt_pct = $urandom_range(60, 5);
    k_early_pm = $urandom_range(120, 40);
    k_fixed_pct = $urandom_range(25, 5);
    // the bulk copy lane loses copy-phase cycles to the latency lane; the egress instance
    // and the latency copy lane's have the read enable tied high
    k_rd_en_pct = (copy_mode && !cl_lane) ? $urandom_range(90, 40) : 100;
    // the latency copy lane's slots land slowly enough to be read while they land
    if (cl_lane && k_land_max != 0) k_land_max = $urandom_range(40, 12);
    land_max0 = k_land_max;
    n_act     = (NUM_CH > 5) ? 5 : NUM_CH;
    k_active  = '0;
    while ($countones(k_active) < n_act) k_active[$urandom_range(NUM_CH-1)] = 1'b1;
    k_credit = $urandom_range(1) ? LBUF_SLOTS / (n_act + 1) : LBUF_SLOTS / 2;
    do lc = $urandom_range(NUM_CH - 1); while (!k_active[lc] || lc == 0);
    k_active[0] = 1'b1;
    k_lat       = '0;
    k_lat[lc]   = 1'b1;
    $display("tb_pack: %s, %s instance, channels %b, latency class %b", CFG_NAME,
             copy_mode ? "copy" : "egress", k_active, k_lat);
    $display("%s", $sformatf({"tb_pack: ready %0d%%, stalls %0d per mille, long stalls %0d per",
                              " 100000, posting %0d%%, landing 0..%0d"}, k_ready_pct, k_stall_pm,
                               k_long_pm, k_post_pct, k_land_max));
    $display("tb_pack: burst limit %0d beats, errors %0d per mille, gaps 0..%0d, early %0d pm",
             k_blim, k_err_pm, k_gap_max, k_early_pm);
    $display("tb_pack: %0d slots per channel; %s, read enable high at %0d%% of run starts",
             k_credit, !copy_mode ? "egress" : cl_lane ? "latency copy lane" : "bulk copy lane",
             k_rd_en_pct);
    wait_cycles(10);
    rst_n = 1'b1;
    wait_cycles(4);
    if (pack_ctl_busy != '0 || pack_egr_valid || pack_lbuf_rd_valid || pack_lbuf_pop_valid ||
        pack_lbuf_pkt_pop || pack_lbuf_lat_pkt_pop) begin
      fail("after reset: busy, a beat, a read or a pop");
    end
    for (int c = 0; c < NUM_CH; c++) begin
      automatic int cc = c;
      fork
        sender(cc);
      join_none
    end
    lanes_phase();
    $display("tb_pack: lane phase done at cycle %0d, %0d packets", cyc, n_pkts_done);
    if (copy_mode) begin
      plane_phase();
      $display("tb_pack: plane phase done at cycle %0d, %0d packets", cyc, n_pkts_done);
    end else begin
      gather_phase();
      $display("tb_pack: gather phase done at cycle %0d, %0d packets", cyc, n_pkts_done);
    end
    traffic_on = 1'b1;
    fork
      wait_cycles(RUN_CYC);
      commands(RUN_CYC);
      begin
        // the output ready low for a long stretch in the middle of the traffic
        wait_cycles(RUN_CYC / 3);
        force_stall = LONG_STALL;
      end
    join
    traffic_on = 1'b0;
    end_checks("after random traffic");
    dead_case();
    end_checks("after the dead-entry case");
    $display("tb_pack: random phase done at cycle %0d, %0d packets, %0d beats out", cyc,
             n_pkts_done, n_beats_out);
    tput_phase();
    end_checks("at the end");
    $display("%s", $sformatf({"tb_pack: %0d packets, %0d slots posted (%0d keyhole), %0d beats",
                              " read, %0d beats out, %0d descriptor ends (%0d with a code)"},
                               n_pkts_done, n_slots_posted, n_fixed, n_beats_read, n_beats_out,
                               n_desc_ends, n_err_ends));
    $display("%s", $sformatf({"tb_pack: %0d beats ending several descriptors, %0d null-slot",
                              " ends, %0d halts with %0d closing beats, %0d drains (%0d of the",
                              " current packet, %0d entries dropped), %0d latency overtakes"},
                               n_multi_end, n_null, n_halts, n_closes, n_drains, n_drain_cur,
                               n_drop_pops, n_overtakes));
    $display("tb_pack: %0d dead packet entries removed by the landing-buffer model", n_dead_pops);
    $display("%s", $sformatf({"tb_pack: %0d beats with a read code, %0d clean beats after a",
                              " failing descriptor in the beat, %0d cycles waiting for the bank",
                              " phase, %0d long output stalls, %0d 3-D descriptors"}, n_err_beats,
                               n_err_clean, n_bank_waits, n_long_stalls, n_planes));
    $display("tb_pack: %0d beats whose code starts inside the beat, %0d failing slots with %s",
             n_err_mid, n_err_mid_slot, "their failing beat after their first");
    $display("tb_pack: %0d cut-through reads (%0d of bulk slots; by leading beats written: %p),",
             n_cut_reads, n_cut_bulk, n_cut_wbeats);
    $display("tb_pack: %0d cycles a readable beat waited for the read enable", n_rd_en_waits);
    // a run that exercised nothing cannot pass
    for (int i = 0; i < DATA_BYTES; i++) begin
      if (!lane_seen[i]) fail($sformatf("coverage: no packet started at lane %0d", i));
    end
    if (!copy_mode) begin
      for (int i = 1; i <= PREFETCH; i++) begin
        if (!gather_seen[i]) fail($sformatf("coverage: no packet of %0d descriptors", i));
      end
      if (n_multi_end == 0) fail("coverage: no beat ended several descriptors");
      if (n_null == 0) fail("coverage: no packet ended by a null slot");
      if (n_closes == 0) fail("coverage: no packet closed after a halt");
      if (n_overtakes == 0) fail("coverage: no latency-class packet overtook a bulk one");
      if (n_err_clean == 0) fail("coverage: no clean beat after a failing descriptor");
    end else begin
      if (n_planes == 0) fail("coverage: no 3-D descriptor");
      if (n_closes != 0 || n_null != 0) fail("copy packets closed by a halt or a null slot");
    end
    if (n_drains != DRAINS || n_drain_cur == 0 || n_dead_pops == 0) fail("coverage: drains");
    if (n_halts != HALTS) fail("coverage: halts");
    if (n_fixed == 0) fail("coverage: no keyhole slot");
    if (n_err_ends == 0 || n_err_beats == 0)
      fail("coverage: no descriptor end or beat with a code");
    if (n_err_mid == 0 || n_err_mid_slot == 0)
      fail("coverage: no code starting inside a beat or after a slot's first beat");
    if (n_bank_waits == 0) fail("coverage: the packer never waited for its bank phase");
    if (n_long_stalls == 0) fail("coverage: no long output stall");
    if (cl_lane && land_max0 > 0 && n_cut_reads == 0) fail("coverage: no cut-through read");
    if (!copy_mode && land_max0 > 0 && n_cut_bulk == 0)
      fail("coverage: no cut-through read of a bulk slot");
    if (copy_mode && !cl_lane && n_rd_en_waits == 0)
      fail("coverage: no read waited for the read enable");
    if (copy_mode && !cl_lane && n_cut_reads != 0) fail("a cut-through read in the bulk copy lane");
    finish_test();
  end

  // +UT_DEBUG: a line of the bench state every 2,000 cycles
  initial begin : debug_mon
    if ($test$plusargs("UT_DEBUG")) begin
      forever begin
        wait_cycles(2000);
        $display("debug %0d: free %0d, out %0d, read %0d, order %0d+%0d, current %0d, channel %0d",
                 cyc, free_q.size(), n_beats_out, n_beats_read, bulk_q.size(), lat_q.size(),
                 u_lbuf.cur_id, pack_lbuf_chan);
        for (int c = 0; c < NUM_CH; c++) begin
          if (k_active[c]) begin
            $display("  channel %0d: pending %0d, slots %0d, expected %0d, halt %0b drain %0b", c,
                     pend_q[c].size(), list_q[c].size(), exp_pkts[c].size(), halt_on[c],
                     drain_flag[c]);
          end
        end
      end
    end
  end

  initial begin : watchdog
    repeat (WATCHDOG_CYC) @(posedge clk);
    fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYC));
    finish_test();
  end

endmodule
