// tb_pack_sink: output side of the packer unit bench (the egress port, or the copy writer
// for the copy packer): drives egr_pack_ready (registered, random with stalls of 50 to 400
// cycles and, at k_long_pm or when the test sets force_stall, stalls of thousands of
// cycles) and checks every accepted
// packed beat against the expected byte stream of its channel (tb_pack_pkg, filled by
// tb_pack_lbuf as slots are posted).
// Expected beat: DATA_BYTES bytes and last = 0 unless the packet's end is known and at most
// DATA_BYTES bytes remain, then those bytes and last = 1; data on lanes 0 to count-1;
// desc_ends and desc_errs of the descriptors whose last byte is in the beat, oldest first,
// zero beyond; err, the sticky read code of the descriptor of the beat's last byte up to
// that byte (specification: packed stream, copy path: the first failing code of the
// descriptor up to and including the beat's bytes). A beat ending a descriptor on its
// last lane must wait until more bytes of the
// packet were posted. Also checks one packet at a time, valid and payload held until ready
// (unless the channel drains), no beat of a draining channel accepted, the offered beat's
// channel busy. Beats are taken at the rising edge and compared at the falling edge; what
// was posted in the cycle of the handshake does not count as known.
module tb_pack_sink
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import tb_pack_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
    input  logic                   pack_egr_valid,
    output logic                   egr_pack_ready,
    input  pkt_beat_t              pack_egr_beat,
    input  logic      [NUM_CH-1:0] pack_ctl_busy
);

  typedef struct {
    pkt_beat_t beat;
    longint    cyc;
  } hs_t;

  hs_t         hs_q                                                               [$];
  int          open_chan;  // channel of the packet being sent, -1 between packets
  bit          prev_valid;
  bit          prev_ready;
  pkt_beat_t   prev_beat;
  int unsigned stall_left;

  initial begin
    open_chan  = -1;
    prev_valid = 1'b0;
    stall_left = 0;
  end

  // ---------------------------------------------------------------- ready
  always @(posedge clk) begin
    if (!rst_n) begin
      egr_pack_ready <= 1'b0;
    end else if (force_stall > 0) begin
      stall_left  = force_stall - 1;
      force_stall = 0;
      n_long_stalls++;
      egr_pack_ready <= 1'b0;
    end else if (stall_left > 0) begin
      stall_left--;
      egr_pack_ready <= 1'b0;
    end else if (k_long_pm != 0 && $urandom_range(99999) < k_long_pm) begin
      stall_left = $urandom_range(4000, 1000);
      n_long_stalls++;
      egr_pack_ready <= 1'b0;
    end else if (k_stall_pm != 0 && $urandom_range(999) < k_stall_pm) begin
      stall_left = $urandom_range(400, 50);
      egr_pack_ready <= 1'b0;
    end else begin
      egr_pack_ready <= ($urandom_range(99) < k_ready_pct);
    end
  end

  // ---------------------------------------------------------------- handshake rules
  always @(posedge clk) begin
    if (rst_n) begin
      if (prev_valid && !prev_ready && !ctl_all_cmd[prev_beat.chan].drain) begin
        if (!pack_egr_valid) fail("pack_egr_valid dropped before egr_pack_ready");
        else if (pack_egr_beat != prev_beat) fail("packed beat changed before egr_pack_ready");
      end
      if (pack_egr_valid) begin
        if (int'(pack_egr_beat.chan) >= NUM_CH) begin
          fail($sformatf("beat of channel %0d out of range", pack_egr_beat.chan));
        end else if (ctl_all_cmd[pack_egr_beat.chan].drain) begin
          fail($sformatf("beat of draining channel %0d offered", pack_egr_beat.chan));
        end else if (!pack_ctl_busy[pack_egr_beat.chan]) begin
          fail($sformatf("beat of channel %0d offered with its busy bit low", pack_egr_beat.chan));
        end
      end
      if (pack_egr_valid && egr_pack_ready) begin
        if (int'(pack_egr_beat.chan) < NUM_CH && ctl_all_cmd[pack_egr_beat.chan].drain) begin
          fail($sformatf("beat of draining channel %0d accepted", pack_egr_beat.chan));
        end else begin
          hs_q.push_back('{beat: pack_egr_beat, cyc: cyc});
        end
      end
      // a drained channel's open packet is withdrawn
      if (open_chan >= 0 && ctl_all_cmd[open_chan].drain) open_chan = -1;
      prev_valid = pack_egr_valid;
      prev_ready = egr_pack_ready;
      prev_beat  = pack_egr_beat;
    end else begin
      prev_valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------- beat comparison
  task automatic check_beat(input pkt_beat_t b, input longint hcyc);
    int unsigned c;
    longint      known;
    longint      rem;
    longint      rem_known;
    bit          fin;
    int unsigned exp_cnt;
    bit          exp_last;
    int unsigned n_end;
    err_e        codes      [PREFETCH];
    bit          end_at_top;
    c = b.chan;
    if (open_chan >= 0 && c != open_chan) begin
      fail($sformatf("beat of channel %0d inside the open packet of channel %0d", c, open_chan));
    end
    if (exp_pkts[c].size() == 0) begin
      fail($sformatf(
           "beat of channel %0d (count %0d last %0b), no packet expected", c, b.count, b.last));
      return;
    end
    // what the packer could know when the beat left
    known = posted[c];
    if (last_link_cyc[c] >= hcyc) known -= last_link_bytes[c];
    rem       = exp_pkts[c][0].start + exp_pkts[c][0].size - sent[c];
    rem_known = known - sent[c];
    if (rem_known > rem) rem_known = rem;
    fin = exp_pkts[c][0].final_cyc >= 0 && exp_pkts[c][0].final_cyc < hcyc && rem_known == rem;
    if (fin && rem <= DATA_BYTES) begin
      exp_cnt  = rem;
      exp_last = 1'b1;
    end else begin
      exp_cnt  = DATA_BYTES;
      exp_last = 1'b0;
      if (rem_known < DATA_BYTES) begin
        fail($sformatf(
             {
               "channel %0d packet %0d: beat (count %0d last %0b) sent when %0d bytes",
               " were known and the end was %0sknown"
             },
             c,
             exp_pkts[c][0].id,
             b.count,
             b.last,
             rem_known,
             fin ? "" : "not "
             ));
      end
    end
    if (int'(b.count) != exp_cnt || b.last != exp_last) begin
      fail($sformatf(
           "channel %0d packet %0d beat %0d: count %0d last %0b, expected %0d %0b",
           c,
           exp_pkts[c][0].id,
           exp_pkts[c][0].beats,
           b.count,
           b.last,
           exp_cnt,
           exp_last
           ));
    end
    for (int j = 0; j < exp_cnt && j < exp_bytes[c].size(); j++) begin
      if (b.data[8*j+:8] !== exp_bytes[c][j]) begin
        fail($sformatf(
             "channel %0d packet %0d beat %0d lane %0d: byte %02x, expected %02x",
             c,
             exp_pkts[c][0].id,
             exp_pkts[c][0].beats,
             j,
             b.data[8*j+:8],
             exp_bytes[c][j]
             ));
        break;
      end
    end
    // descriptor ends in the beat
    n_end      = 0;
    end_at_top = 1'b0;
    while (dend_q[c].size() > 0 && dend_q[c][0].abs_idx < sent[c] + exp_cnt) begin
      if (dend_q[c][0].abs_idx == sent[c] + DATA_BYTES - 1) end_at_top = 1'b1;
      if (n_end < PREFETCH) codes[n_end] = dend_q[c][0].code;
      n_end++;
      if (dend_q[c][0].code != ERR_OK) n_err_ends++;
      void'(dend_q[c].pop_front());
    end
    n_desc_ends += n_end;
    if (n_end > 1) n_multi_end++;
    if (int'(b.desc_ends) != n_end) begin
      fail($sformatf(
           "channel %0d packet %0d beat %0d: desc_ends %0d, expected %0d",
           c,
           exp_pkts[c][0].id,
           exp_pkts[c][0].beats,
           b.desc_ends,
           n_end
           ));
    end
    for (int i = 0; i < PREFETCH; i++) begin
      err_e e;
      e = (i < n_end) ? codes[i] : ERR_OK;
      if (b.desc_errs[i] != e) begin
        fail($sformatf(
             "channel %0d packet %0d beat %0d: desc_errs[%0d] %0d, expected %0d",
             c,
             exp_pkts[c][0].id,
             exp_pkts[c][0].beats,
             i,
             b.desc_errs[i],
             e
             ));
      end
    end
    if (!exp_last && end_at_top && rem_known <= DATA_BYTES) begin
      fail($sformatf(
           {
             "channel %0d packet %0d beat %0d: beat ending a descriptor sent before",
             " more bytes of its packet were known"
           },
           c,
           exp_pkts[c][0].id,
           exp_pkts[c][0].beats
           ));
    end
    // sticky read code of the descriptor of the beat's last byte
    begin
      err_e e;
      e = (exp_cnt > 0 && exp_err[c].size() >= exp_cnt) ? exp_err[c][exp_cnt-1] : ERR_OK;
      if (b.err != e) begin
        fail($sformatf(
             "channel %0d packet %0d beat %0d: err %0d, expected %0d",
             c,
             exp_pkts[c][0].id,
             exp_pkts[c][0].beats,
             b.err,
             e
             ));
      end
      if (e != ERR_OK) n_err_beats++;
      else if (exp_err[c].size() > 0 && exp_err[c][0] != ERR_OK) n_err_clean++;
      // first lane that carries the code: the first byte of the last byte's descriptor
      // whose code is set
      if (e != ERR_OK && exp_desc[c].size() >= exp_cnt) begin
        int unsigned lane;
        lane = exp_cnt - 1;
        while (lane > 0 && exp_desc[c][lane-1] == exp_desc[c][exp_cnt-1] &&
               exp_err[c][lane-1] != ERR_OK)
        lane--;
        if (int'(b.err_lane) != lane) begin
          fail($sformatf(
               "channel %0d packet %0d beat %0d: err_lane %0d, expected %0d",
               c,
               exp_pkts[c][0].id,
               exp_pkts[c][0].beats,
               b.err_lane,
               lane
               ));
        end
        if (lane != 0) n_err_mid++;
      end else if (b.err_lane != '0) begin
        fail($sformatf(
             "channel %0d packet %0d beat %0d: err_lane %0d without a code",
             c,
             exp_pkts[c][0].id,
             exp_pkts[c][0].beats,
             b.err_lane
             ));
      end
    end
    // consume
    for (int j = 0; j < exp_cnt && exp_bytes[c].size() > 0; j++) void'(exp_bytes[c].pop_front());
    for (int j = 0; j < exp_cnt && exp_err[c].size() > 0; j++) void'(exp_err[c].pop_front());
    for (int j = 0; j < exp_cnt && exp_desc[c].size() > 0; j++) void'(exp_desc[c].pop_front());
    sent[c] += exp_cnt;
    n_beats_out++;
    if (k_trace_gaps && exp_pkts[c][0].beats > 0 && hcyc != exp_pkts[c][0].last_cyc + 1) begin
      $display("tb_pack: channel %0d packet %0d: %0d idle cycles after beat %0d (cycle %0d)", c,
               exp_pkts[c][0].id, hcyc - exp_pkts[c][0].last_cyc - 1, exp_pkts[c][0].beats - 1,
               exp_pkts[c][0].last_cyc);
    end
    if (exp_pkts[c][0].beats == 0) exp_pkts[c][0].first_cyc = hcyc;
    exp_pkts[c][0].beats++;
    exp_pkts[c][0].last_cyc = hcyc;
    if (exp_last) begin
      done_q.push_back('{id: exp_pkts[c][0].id, chan: c, beats: exp_pkts[c][0].beats,
                       first_cyc: exp_pkts[c][0].first_cyc, last_cyc: hcyc});
      if (exp_pkts[c][0].trunc) n_closes++;
      n_pkts_done++;
      void'(exp_pkts[c].pop_front());
      open_chan = -1;
    end else begin
      open_chan = c;
    end
  endtask

  always @(negedge clk) begin
    while (hs_q.size() > 0) begin
      hs_t h;
      h = hs_q.pop_front();
      check_beat(h.beat, h.cyc);
    end
  end

endmodule
