// tb_pack_lbuf: landing buffer and sequencer side of the packer unit bench.
// Posts the accepted bursts (tb_pack_pkg pend_q) one per cycle into landing slots, linked
// at the tail of the channel's list; a slot shows ready a random time later (in list
// order; a null slot at once), never in the first cycle it can be shown (as in the landing
// buffer, a slot's first beat is written at the earliest in that cycle, and shown in the
// next), and shows its first failing code once ready or once its failing beat is written
// (cut-through, below). Keeps the packet orders (registered heads, pushed with the
// pkt_first slot), the head look-up of pack_lbuf_chan, read data LBUF_RD_LAT cycles after a
// read, pops, and the drain frees.
// Every entry of a draining channel is dead: a dead head, or the head of a draining
// channel, is hidden (valid low, with the drain of the cycle) and removed by the model
// itself, as the landing buffer does. Drives seq_pack_idle: no burst of the channel left to
// post and none being posted. Every posted slot extends the channel's expected byte stream.
// Checks (specification: packer, packet order): reads only of the current packet's ready
// head slot, in beat order, never of a draining channel; pops only after every beat was
// read (a null slot unread); a packet's entry popped once, as soon as the head register
// shows its pkt_last slot (present, ready or not), or at its drop (first drain cycle) or
// close (a halted, idle channel with no slot left) if that comes first, and by the end of
// the packet; the packet the packer works on next is one it could have taken from the order
// heads shown between the end of the previous packet and its first action on it (the
// latency-class head first); pack_lbuf_chan names the current packet's channel until its
// end. A channel holds at most k_credit slots, and only the current packet (or, between
// packets, the one the packer would take) posts to the last free slot or beyond its
// credit, so the traffic cannot deadlock.
// Bank phases (specification: packer, bank phase): a phase counter steps every cycle; the
// consumer's bank (lbuf_pack_rd_bank, registered) is the phase, or the phase plus
// LBUF_BANKS / 2 for the copy packer. Every slot has a bank rotation, the channel's bank
// phase (beats of its earlier slots; moved by a random amount at a drain, as the landing
// buffer's cancels move it), shown in the head register (rot); a read must be in the cycle
// whose bank is (beat + rot) mod LBUF_BANKS. copy_mode (tb_pack_pkg): every entry goes to
// the one order the copy packer follows (lbuf_pack_pkt); no latency-class order is shown.
// Cut-through (specification: packer, read enable and cut-through; landing buffer, copy
// lanes and cut-through): a slot's beats are written one by one between its allocation and
// its ready cycle (0 to 2 cycles apart, the last at ready), the head register shows wbeats,
// the leading beats written (0 for a slot of the bulk copy lane, and 0 in the first cycle
// the slot can be shown), and the first failing code once its beat is among them; a read
// of beat b of a slot that is not ready is allowed only with b below the wbeats shown, and
// of a bulk slot only in the cycle after a read of the same channel (a read stream).
// lbuf_pack_rd_en (registered): high in every cycle unless k_rd_en_pct is below 100 (bulk
// copy lane: low in runs of 1 to BURST_BEATS cycles, as while the latency lane holds the
// copy phase); a read in a cycle with it low, or without the packer's
// registered read request pack_lbuf_rd_req, is an error.
// Outputs are registered at the rising edge, the head slot too: it shows the head of the
// channel pack_lbuf_chan named in the cycle before, as the landing buffer does.
module tb_pack_lbuf
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import tb_pack_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  chan_cmd_t  [ NUM_CH-1:0] ctl_all_cmd,
    output logic       [ NUM_CH-1:0] seq_pack_idle,
    output pkt_head_t                lbuf_pack_pkt,
    output pkt_head_t                lbuf_pack_lat_pkt,
    input  logic                     pack_lbuf_pkt_pop,
    input  logic                     pack_lbuf_lat_pkt_pop,
    input  logic       [   CH_W-1:0] pack_lbuf_chan,
    output slot_head_t               lbuf_pack_head,
    input  logic                     pack_lbuf_rd_req,
    input  logic                     pack_lbuf_rd_valid,
    input  lbuf_rd_t                 pack_lbuf_rd,
    output logic                     lbuf_pack_rdata_valid,
    output logic       [ DATA_W-1:0] lbuf_pack_rdata,
    input  logic                     pack_lbuf_pop_valid,
    input  logic       [   CH_W-1:0] pack_lbuf_pop_chan,
    output logic       [LBANK_W-1:0] lbuf_pack_rd_bank,
    output logic                     lbuf_pack_rd_en
);

  int cur_id;  // packet the packer works on (-1: none since the last end)
  bit end_now;  // the current packet ends in this cycle
  // the packets the packer may take next: for each cycle since the last end, the head it
  // would take (-1: none), and whether a bulk head was shown beside a latency-class one
  int cand_id[$];
  bit cand_over[$];
  int bulk_raw_id;  // packet ids of the registered order heads
  int lat_raw_id;
  logic [CH_W-1:0] named_q;  // channel pack_lbuf_chan named in the cycle before
  bit alloc_valid;  // a burst is being posted in this cycle
  burst_t alloc_item;
  int unsigned alloc_slot;
  int unsigned alloc_chan;
  bit pipe_v[LBUF_RD_LAT];
  logic [DATA_W-1:0] pipe_d[LBUF_RD_LAT];
  longint last_ready[NUM_CH];
  bit drain_seen[NUM_CH];
  logic [LBANK_W-1:0] phase;  // the buffer's phase counter
  logic [LBANK_W-1:0] ch_phase[NUM_CH];  // each channel's bank phase
  logic [NUM_CH-1:0] idle_now;

  // Packet id of the current packet, or -1.
  function automatic int cur_pkt();
    return cur_id;
  endfunction

  // The packet the packer works on: cur_id, or the first action on a new one (a read, a
  // pop or its entry's pop), which must be one it could have taken since the last end.
  task automatic identify(input int id, input string how);
    bit ok;
    bit over;
    if (cur_id >= 0) begin
      if (id != cur_id) begin
        fail($sformatf("%s of packet %0d, the current packet is %0d", how, id, cur_id));
      end
      return;
    end
    ok   = 1'b0;
    over = 1'b0;
    foreach (cand_id[i]) begin
      if (cand_id[i] == id) begin
        ok = 1'b1;
        over |= cand_over[i];
      end
    end
    if (!ok) begin
      fail($sformatf(
           "%s of packet %0d, which the packer could not take (heads since the last end: %p)",
           how,
           id,
           cand_id
           ));
    end
    if (over) n_overtakes++;
    cur_id = id;
    cand_id.delete();
    cand_over.delete();
  endtask

  // The current packet ends: its entry must have been popped.
  task automatic end_cur(input string how);
    if (cur_id < 0) return;
    if (ents.exists(cur_id) && !ents[cur_id].popped) begin
      fail($sformatf("packet %0d ended (%s) with its order entry not popped", cur_id, how));
    end else if (ents.exists(cur_id)) begin
      ents.delete(cur_id);
    end
    cur_id = -1;
  endtask

  // The head the packer would take in this cycle, from the heads shown (registered).
  task automatic note_candidate();
    int id;
    bit over;
    if (cur_id >= 0) return;
    id   = lbuf_pack_lat_pkt.valid ? lat_raw_id : lbuf_pack_pkt.valid ? bulk_raw_id : -1;
    over = lbuf_pack_lat_pkt.valid && lbuf_pack_pkt.valid;
    if (cand_id.size() > 0 && cand_id[$] == id && cand_over[$] == over) return;
    cand_id.push_back(id);
    cand_over.push_back(over);
  endtask

  function automatic bit slot_ready(input int unsigned s);
    return slots[s].ready_cyc <= cyc;
  endfunction

  // Leading beats of slot s that a head register shown in cycle t counts as written: every
  // egress slot's and a latency-class copy slot's, 0 for a bulk copy slot.
  function automatic int unsigned wbeats_at(input int unsigned s, input longint t);
    int unsigned n;
    if (copy_mode && !slots[s].meta.lat) return 0;
    n = 0;
    while (n < slots[s].nbeats && slots[s].wr_cyc[n] <= t) n++;
    return n;
  endfunction

  // The cycles from which the beats of slot s count as written: from the second cycle after
  // its allocation, 0 to 2 cycles apart, the last one at its ready cycle.
  task automatic set_beat_writes(input int unsigned s);
    longint t;
    t = cyc + 2;
    for (int unsigned k = 0; k < slots[s].nbeats; k++) begin
      if (k + 1 == slots[s].nbeats || t > slots[s].ready_cyc) t = slots[s].ready_cyc;
      slots[s].wr_cyc[k] = t;
      t += longint'($urandom_range(2));
    end
  endtask

  // Read enable of the next cycle: runs of 1 to BURST_BEATS low cycles start in
  // 100 - k_rd_en_pct percent of the cycles.
  int unsigned rd_en_low_left;
  function automatic bit rd_en_next();
    if (k_rd_en_pct >= 100) return 1'b1;
    if (rd_en_low_left > 0) begin
      rd_en_low_left--;
      return 1'b0;
    end
    if ($urandom_range(99) >= k_rd_en_pct) begin
      rd_en_low_left = $urandom_range(BURST_BEATS - 1);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------- consumer reads
  longint      last_rd_cyc = -2;  // cycle and channel of the last read
  int unsigned last_rd_ch;
  task automatic do_read();
    int unsigned ch;
    int unsigned s;
    // a read is of the head slot the head register shows: of the channel named in the cycle
    // before (in the cycle a packet ends, pack_lbuf_chan may already name the next one)
    ch        = int'(named_q);
    pipe_v[0] = 1'b0;
    pipe_d[0] = rand_word();
    if (!pack_lbuf_rd_valid) return;
    if (ch >= NUM_CH) begin
      fail($sformatf("read with pack_lbuf_chan %0d out of range", ch));
      return;
    end
    if (ctl_all_cmd[ch].drain) fail($sformatf("read of draining channel %0d", ch));
    if (list_q[ch].size() == 0) begin
      fail($sformatf("read of channel %0d, which has no slot", ch));
      return;
    end
    s = list_q[ch][0];
    if (int'(pack_lbuf_rd.slot) != s) begin
      fail($sformatf("read of slot %0d, head of channel %0d is slot %0d", pack_lbuf_rd.slot, ch, s
           ));
      return;
    end
    if (!lbuf_pack_rd_en) fail($sformatf("read of slot %0d with lbuf_pack_rd_en low", s));
    if (!pack_lbuf_rd_req) fail($sformatf("read of slot %0d without pack_lbuf_rd_req", s));
    if (!slot_ready(s)) begin
      if (int'(pack_lbuf_rd.beat) >= int'(wbeats_at(s, cyc))) begin
        fail($sformatf(
             "read of beat %0d of slot %0d before it is ready, %0d leading beats written",
             pack_lbuf_rd.beat,
             s,
             wbeats_at(
                 s, cyc
             )
             ));
      end else if (!slots[s].meta.lat && !(last_rd_cyc + 1 == cyc && last_rd_ch == ch)) begin
        fail($sformatf(
             "read of beat %0d of bulk slot %0d before it is ready, not right after a read of %s",
             pack_lbuf_rd.beat,
             s,
             "its channel"
             ));
      end else begin
        n_cut_reads++;
        if (!slots[s].meta.lat) n_cut_bulk++;
        n_cut_wbeats[wbeats_at(s, cyc)]++;
      end
    end
    last_rd_cyc = cyc;
    last_rd_ch  = ch;
    identify(slots[s].pkt_id, $sformatf("read of slot %0d", s));
    if (LBANK_W'(int'(pack_lbuf_rd.beat) + int'(slots[s].rot)) != lbuf_pack_rd_bank) begin
      fail($sformatf(
           "read of beat %0d of slot %0d (rotation %0d) in the cycle of bank %0d",
           pack_lbuf_rd.beat,
           s,
           slots[s].rot,
           lbuf_pack_rd_bank
           ));
    end
    if (int'(pack_lbuf_rd.beat) != slots[s].beats_read || slots[s].beats_read >= slots[s].nbeats)
    begin
      fail($sformatf(
           "read of beat %0d of slot %0d: %0d of its %0d beats read before",
           pack_lbuf_rd.beat,
           s,
           slots[s].beats_read,
           slots[s].nbeats
           ));
    end
    pipe_v[0] = 1'b1;
    pipe_d[0] = slots[s].data[pack_lbuf_rd.beat];
    slots[s].beats_read++;
    n_beats_read++;
  endtask

  // ---------------------------------------------------------------- slot pops
  task automatic free_head(input int unsigned ch);
    int unsigned s;
    s             = list_q[ch].pop_front();
    slots[s].busy = 1'b0;
    free_q.push_back(s);
  endtask

  task automatic do_pop();
    int unsigned ch;
    int unsigned s;
    if (!pack_lbuf_pop_valid) return;
    ch = int'(pack_lbuf_pop_chan);
    if (ch >= NUM_CH) begin
      fail($sformatf("pop of channel %0d out of range", ch));
      return;
    end
    if (ctl_all_cmd[ch].drain) begin
      fail($sformatf("pop of draining channel %0d", ch));
      return;
    end
    if (list_q[ch].size() == 0) begin
      fail($sformatf("pop of channel %0d, which has no slot", ch));
      return;
    end
    s = list_q[ch][0];
    if (!slot_ready(s)) fail($sformatf("pop of slot %0d before it is ready", s));
    if (slots[s].beats_read != slots[s].nbeats) begin
      fail($sformatf(
           "pop of slot %0d after %0d of its %0d beats were read",
           s,
           slots[s].beats_read,
           slots[s].nbeats
           ));
    end
    identify(slots[s].pkt_id, $sformatf("pop of slot %0d", s));
    if (ents.exists(slots[s].pkt_id)) begin
      ents[slots[s].pkt_id].n_popped++;
      if (slots[s].meta.pkt_last) begin
        ents[slots[s].pkt_id].last_popped = 1'b1;
        end_now                           = 1'b1;
      end
    end
    free_head(ch);
  endtask

  // ---------------------------------------------------------------- packet order
  task automatic do_pkt_pop();
    int          which;
    int unsigned id;
    int unsigned ch;
    bit          shown;
    bit          close;
    if (pack_lbuf_pkt_pop && pack_lbuf_lat_pkt_pop) begin
      fail("both packet orders popped in one cycle");
      return;
    end
    which = pack_lbuf_lat_pkt_pop ? SEL_LAT : pack_lbuf_pkt_pop ? SEL_BULK : 0;
    if (which == 0) return;
    if ((which == SEL_LAT) ? lat_q.size() == 0 : bulk_q.size() == 0) begin
      fail($sformatf("pop of the empty %s packet order", which == SEL_LAT ? "latency" : "bulk"));
      return;
    end
    id = (which == SEL_LAT) ? lat_q[0] : bulk_q[0];
    ch = ents[id].chan;
    identify(int'(id), $sformatf("pop of the %s order entry", which == SEL_LAT ? "latency" : "bulk"
             ));
    // the head register shows the packet's pkt_last slot
    shown = lbuf_pack_head.present && lbuf_pack_head.meta.pkt_last &&
        int'(lbuf_pack_head.meta.chan) == ch && slots[lbuf_pack_head.slot].busy &&
        slots[lbuf_pack_head.slot].pkt_id == id;
    close = !copy_mode && ctl_all_cmd[ch].halt && seq_pack_idle[ch] && list_q[ch].size() == 0 &&
        !lbuf_pack_head.present;
    if (ctl_all_cmd[ch].drain) begin
      n_drop_pops++;
      end_now = 1'b1;
    end else if (close) begin
      if (ents[id].n_popped != ents[id].n_linked) begin
        fail($sformatf(
             "packet %0d of channel %0d closed with %0d of its %0d slots popped",
             id,
             ch,
             ents[id].n_popped,
             ents[id].n_linked
             ));
      end
      end_now = 1'b1;
    end else if (!shown && !ents[id].last_popped) begin
      fail($sformatf(
           "packet %0d of channel %0d: entry popped before its pkt_last slot was shown (%0b %0b)",
           id,
           ch,
           ctl_all_cmd[ch].halt,
           seq_pack_idle[ch]
           ));
    end
    ents[id].popped = 1'b1;
    if (which == SEL_LAT) void'(lat_q.pop_front());
    else void'(bulk_q.pop_front());
  endtask

  // The current packet's entry is popped as soon as the head register shows its pkt_last
  // slot (specification: packer, packet order).
  task automatic check_prompt_pop();
    if (cur_id < 0 || !ents.exists(cur_id) || ents[cur_id].popped) return;
    if (pack_lbuf_pkt_pop || pack_lbuf_lat_pkt_pop) return;
    if (lbuf_pack_head.present && lbuf_pack_head.meta.pkt_last &&
        int'(lbuf_pack_head.meta.chan) == ents[cur_id].chan && slots[lbuf_pack_head.slot].busy &&
        slots[lbuf_pack_head.slot].pkt_id == cur_id) begin
      fail($sformatf(
           "packet %0d: its pkt_last slot %0d is shown and its entry is not popped",
           cur_id,
           lbuf_pack_head.slot
           ));
    end
  endtask

  // ---------------------------------------------------------------- dead entries
  // A dead head, or the head of a draining channel, leaves by itself in the cycle it is
  // the head; a packer pop of the same head (the drop of its current packet) is the same pop.
  task automatic dead_pops();
    if (!pack_lbuf_lat_pkt_pop && lat_q.size() > 0 &&
        (ents[lat_q[0]].dead || ctl_all_cmd[ents[lat_q[0]].chan].drain)) begin
      if (int'(lat_q[0]) == cur_id) fail("the model removed the current packet's entry");
      if (int'(lat_q[0]) != cur_id) ents.delete(lat_q[0]);
      void'(lat_q.pop_front());
      n_dead_pops++;
    end
    if (!pack_lbuf_pkt_pop && bulk_q.size() > 0 &&
        (ents[bulk_q[0]].dead || ctl_all_cmd[ents[bulk_q[0]].chan].drain)) begin
      if (int'(bulk_q[0]) == cur_id) fail("the model removed the current packet's entry");
      if (int'(bulk_q[0]) != cur_id) ents.delete(bulk_q[0]);
      void'(bulk_q.pop_front());
      n_dead_pops++;
    end
  endtask

  // While a channel drains every entry of it is dead.
  task automatic mark_dead();
    foreach (ents[id]) if (ctl_all_cmd[ents[id].chan].drain) ents[id].dead = 1'b1;
  endtask

  // ---------------------------------------------------------------- drain
  task automatic do_drain();
    for (int c = 0; c < NUM_CH; c++) begin
      if (!ctl_all_cmd[c].drain) begin
        drain_seen[c] = 1'b0;
        continue;
      end
      if (!drain_seen[c]) begin
        // first cycle the packer sees the drain: nothing more of the channel is expected
        drain_seen[c] = 1'b1;
        ch_phase[c]   = LBANK_W'($urandom);
        // the current packet of the channel is dropped (its entry popped now or before)
        if (cur_id >= 0 && ents.exists(cur_id) && ents[cur_id].chan == c) begin
          if (!ents[cur_id].popped)
            fail($sformatf("packet %0d dropped, its entry not popped", cur_id));
          ents.delete(cur_id);
          cur_id  = -1;
          end_now = 1'b0;
        end
        exp_pkts[c].delete();
        exp_bytes[c].delete();
        exp_err[c].delete();
        exp_desc[c].delete();
        dend_q[c].delete();
        sent[c]      = posted[c];
        desc_code[c] = ERR_OK;
        desc_num[c]++;
      end
      while (list_q[c].size() > 0 && slot_ready(list_q[c][0])) free_head(c);
    end
  endtask

  // ---------------------------------------------------------------- posting
  task automatic link_alloc();
    int unsigned ch;
    int unsigned s;
    int unsigned lo;
    int unsigned hi;
    int unsigned nb;
    burst_t      b;
    if (!alloc_valid) return;
    alloc_valid = 1'b0;
    b           = alloc_item;
    ch          = alloc_chan;
    s           = alloc_slot;
    if (drain_flag[ch]) begin
      free_q.push_back(s);
      return;
    end
    nb                  = slot_beats(b.meta.first_lane, b.meta.bytes);
    slots[s].busy       = 1'b1;
    slots[s].chan       = ch;
    slots[s].pkt_id     = b.pkt_id;
    slots[s].meta       = b.meta;
    slots[s].data       = b.data;
    slots[s].nbeats     = nb;
    slots[s].beats_read = 0;
    slots[s].rot        = ch_phase[ch];
    ch_phase[ch]        = LBANK_W'(int'(ch_phase[ch]) + nb);
    if (b.meta.bytes == 0) slots[s].ready_cyc = cyc + 1;
    else slots[s].ready_cyc = cyc + 2 + b.land_dly;
    if (slots[s].ready_cyc < last_ready[ch]) slots[s].ready_cyc = last_ready[ch];
    last_ready[ch] = slots[s].ready_cyc;
    set_beat_writes(s);
    list_q[ch].push_back(s);
    n_slots_posted++;
    if (b.meta.fixed) n_fixed++;
    // packet order entry and expected packet
    if (b.meta.pkt_first) begin
      exp_pkt_t p;
      ent_t     e;
      e = '{
          chan: ch,
          lat: b.meta.lat,
          n_linked: 0,
          n_popped: 0,
          last_popped: 1'b0,
          popped: 1'b0,
          dead: 1'b0
      };
      ents[b.pkt_id] = e;
      if (b.meta.lat && !copy_mode) lat_q.push_back(b.pkt_id);
      else bulk_q.push_back(b.pkt_id);
      p = '{
          id: b.pkt_id,
          lat: b.meta.lat,
          start: posted[ch],
          size: 0,
          final_cyc: -1,
          trunc: 1'b0,
          null_end: 1'b0,
          beats: 0,
          first_cyc: -1,
          last_cyc: -1
      };
      exp_pkts[ch].push_back(p);
      lane_seen[b.meta.first_lane] = 1'b1;
    end
    if (ents.exists(b.pkt_id)) ents[b.pkt_id].n_linked++;
    else fail($sformatf("bench: slot of packet %0d without its entry", b.pkt_id));
    if (exp_pkts[ch].size() == 0 || exp_pkts[ch][$].id != b.pkt_id) begin
      fail($sformatf("bench: slot of packet %0d without its expected packet", b.pkt_id));
      return;
    end
    // bytes with their descriptor's code so far, descriptor end and code
    // the slot's code holds from its failing beat (err_beat) on, unless the descriptor
    // failed before
    if (b.meta.err != ERR_OK && b.meta.err_beat != 0) n_err_mid_slot++;
    for (int unsigned k = 0; k < nb; k++) begin
      if (desc_code[ch] == ERR_OK && b.meta.err != ERR_OK && k == int'(b.meta.err_beat))
        desc_code[ch] = b.meta.err;
      beat_lanes(b.meta.first_lane, b.meta.bytes, k, lo, hi);
      for (int unsigned j = lo; j <= hi; j++) begin
        exp_bytes[ch].push_back(b.data[k][8*j+:8]);
        exp_err[ch].push_back(desc_code[ch]);
        exp_desc[ch].push_back(desc_num[ch]);
      end
    end
    posted[ch] += b.meta.bytes;
    exp_pkts[ch][$].size += b.meta.bytes;
    last_link_cyc[ch]   = cyc;
    last_link_bytes[ch] = b.meta.bytes;
    if (b.meta.desc_last) begin
      dend_q[ch].push_back('{abs_idx: posted[ch] - 1, code: desc_code[ch]});
      desc_code[ch] = ERR_OK;
      desc_num[ch]++;
    end
    if (b.meta.pkt_last) begin
      exp_pkts[ch][$].final_cyc = cyc;
      if (b.meta.bytes == 0) begin
        exp_pkts[ch][$].null_end = 1'b1;
        n_null++;
      end
    end
  endtask

  // A packet cut by a halt ends once its last accepted burst is posted.
  task automatic finish_trunc();
    for (int c = 0; c < NUM_CH; c++) begin
      if (trunc_pending[c] < 0 || pend_q[c].size() != 0) continue;
      if (alloc_valid && alloc_chan == c) continue;
      if (exp_pkts[c].size() > 0 && exp_pkts[c][$].id == trunc_pending[c]) begin
        exp_pkts[c][$].final_cyc = cyc;
        exp_pkts[c][$].trunc     = 1'b1;
      end
      trunc_pending[c] = -1;
    end
  endtask

  // Is the burst at the head of pend_q[c] one of the current packet's?
  function automatic bit for_current(input int c);
    int cp;
    cp = cur_id;
    if (cp < 0) begin
      cp = lbuf_pack_lat_pkt.valid ? lat_raw_id : lbuf_pack_pkt.valid ? bulk_raw_id : -1;
    end
    return cp >= 0 && pend_q[c][0].pkt_id == cp;
  endfunction

  task automatic decide_alloc();
    int cand[$];
    int c;
    for (int i = 0; i < NUM_CH; i++) begin
      if (drain_flag[i]) begin
        pend_q[i].delete();
        trunc_pending[i] = -1;
      end
    end
    if (free_q.size() == 0 || $urandom_range(99) >= k_post_pct) return;
    for (int i = 0; i < NUM_CH; i++) begin
      if (hold_left[i] > 0 && pend_q[i].size() == 1) begin
        if (list_q[i].size() == 0) hold_left[i]--;
        continue;
      end
      if (pend_q[i].size() == 0) continue;
      if (list_q[i].size() >= k_credit && !for_current(i)) continue;
      if (free_q.size() > 1 || for_current(i)) cand.push_back(i);
    end
    if (cand.size() == 0) return;
    c           = cand[$urandom_range(cand.size()-1)];
    alloc_valid = 1'b1;
    alloc_chan  = c;
    alloc_item  = pend_q[c].pop_front();
    alloc_slot  = free_q.pop_front();
  endtask

  // ---------------------------------------------------------------- order heads
  // Registered heads; a dead head or one of a draining channel is hidden.
  pkt_head_t bulk_raw;
  pkt_head_t lat_raw;
  bit        bulk_dead;
  bit        lat_dead;

  always_comb begin
    lbuf_pack_pkt           = bulk_raw;
    lbuf_pack_pkt.valid     = bulk_raw.valid && !bulk_dead && !ctl_all_cmd[bulk_raw.chan].drain;
    lbuf_pack_lat_pkt       = lat_raw;
    lbuf_pack_lat_pkt.valid = lat_raw.valid && !lat_dead && !ctl_all_cmd[lat_raw.chan].drain;
  end

  // ---------------------------------------------------------------- clocked model
  initial begin
    cur_id      = -1;
    end_now     = 1'b0;
    alloc_valid = 1'b0;
    for (int i = 0; i < LBUF_RD_LAT; i++) pipe_v[i] = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      last_ready[c] = 0;
      drain_seen[c] = 1'b0;
      ch_phase[c]   = '0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bulk_raw_id = -1;
      lat_raw_id  = -1;
      bulk_raw              <= '0;
      bulk_dead             <= 1'b0;
      lat_raw               <= '0;
      lat_dead              <= 1'b0;
      seq_pack_idle         <= '1;
      lbuf_pack_rdata_valid <= 1'b0;
      lbuf_pack_rdata       <= '0;
      lbuf_pack_head        <= '0;
      phase = LBANK_W'($urandom);
      lbuf_pack_rd_bank <= copy_mode ? LBANK_W'(int'(phase) + LBUF_BANKS / 2) : phase;
      lbuf_pack_rd_en   <= 1'b1;
      rd_en_low_left = 0;
      for (int i = 0; i < LBUF_RD_LAT; i++) pipe_v[i] = 1'b0;
    end else begin
      // read data pipe: the oldest stage goes out in the next cycle
      for (int i = LBUF_RD_LAT - 1; i > 0; i--) begin
        pipe_v[i] = pipe_v[i-1];
        pipe_d[i] = pipe_d[i-1];
      end
      count_bank_wait();
      end_now = 1'b0;
      do_read();
      do_pop();
      do_pkt_pop();
      check_prompt_pop();
      dead_pops();
      do_drain();
      // until its end the look-up names the current packet's channel
      if (cur_id >= 0 && !end_now && ents.exists(
              cur_id
          ) && !ctl_all_cmd[ents[cur_id].chan].drain &&
              int'(pack_lbuf_chan) != ents[cur_id].chan) begin
        fail($sformatf(
             "pack_lbuf_chan %0d inside packet %0d of channel %0d",
             pack_lbuf_chan,
             cur_id,
             ents[cur_id].chan
             ));
      end
      if (end_now) end_cur("last slot popped, closed or dropped");
      note_candidate();
      link_alloc();
      mark_dead();
      finish_trunc();
      decide_alloc();
      for (int c = 0; c < NUM_CH; c++) begin
        idle_now[c] = pend_q[c].size() == 0 && !(alloc_valid && alloc_chan == c);
      end
      seq_pack_idle <= idle_now;
      bulk_raw_id = (bulk_q.size() > 0) ? int'(bulk_q[0]) : -1;
      lat_raw_id  = (lat_q.size() > 0) ? int'(lat_q[0]) : -1;
      bulk_raw.valid <= bulk_q.size() > 0;
      bulk_raw.chan  <= (bulk_q.size() > 0) ? CH_W'(ents[bulk_q[0]].chan) : '0;
      bulk_dead      <= (bulk_q.size() > 0) && ents[bulk_q[0]].dead;
      lat_raw.valid  <= lat_q.size() > 0;
      lat_raw.chan   <= (lat_q.size() > 0) ? CH_W'(ents[lat_q[0]].chan) : '0;
      lat_dead       <= (lat_q.size() > 0) && ents[lat_q[0]].dead;
      load_head();
      lbuf_pack_rdata_valid <= pipe_v[LBUF_RD_LAT-1];
      lbuf_pack_rdata       <= pipe_d[LBUF_RD_LAT-1];
      phase = phase + 1'b1;
      lbuf_pack_rd_bank <= copy_mode ? LBANK_W'(int'(phase) + LBUF_BANKS / 2) : phase;
      lbuf_pack_rd_en   <= rd_en_next();
    end
  end

  // Cycles in which the current packet's head slot was ready with beats left but its next
  // beat was not in this cycle's bank (the packer must wait for its phase).
  task automatic count_bank_wait();
    int          cp;
    int unsigned s;
    cp = cur_pkt();
    if (cp < 0 || pack_lbuf_rd_valid) return;
    if (!ents.exists(cp) || list_q[ents[cp].chan].size() == 0) return;
    s = list_q[ents[cp].chan][0];
    if (slots[s].beats_read >= slots[s].nbeats) return;
    if (!slot_ready(s) && slots[s].beats_read >= wbeats_at(s, cyc)) return;
    if (LBANK_W'(slots[s].beats_read + int'(slots[s].rot)) != lbuf_pack_rd_bank) n_bank_waits++;
    else if (!lbuf_pack_rd_en) n_rd_en_waits++;
  endtask

  // Head register: the head slot of the channel the packer named in this cycle, as the
  // model will be in the next cycle (every event of this cycle included).
  task automatic load_head();
    int unsigned ch;
    int unsigned s;
    slot_head_t  h;
    ch      = int'(pack_lbuf_chan);
    named_q = pack_lbuf_chan;
    h       = '0;
    if (ch < NUM_CH && list_q[ch].size() > 0) begin
      s         = list_q[ch][0];
      h.present = 1'b1;
      h.ready   = slots[s].ready_cyc <= cyc + 1;
      h.slot    = SLOT_W'(s);
      h.meta    = slots[s].meta;
      h.rot     = slots[s].rot;
      h.wbeats  = ($bits(h.wbeats))'(wbeats_at(s, cyc + 1));
      // a slot not ready shows the first failing code only once that beat is written
      if (!h.ready && !(h.meta.err != ERR_OK && int'(h.meta.err_beat) < int'(h.wbeats))) begin
        h.meta.err      = ERR_OK;
        h.meta.err_beat = '0;
      end
    end
    lbuf_pack_head <= h;
  endtask

endmodule
