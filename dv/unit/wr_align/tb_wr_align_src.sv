// tb_wr_align_src: packed-beat source of the write aligner unit bench, as the ingress port
// offers beats to the write side (specification: ingress port, classification and register
// stage; unit interfaces, write side).
// The packets of tb_wr_align_pkg pkt_q leave in order, one packet at a time, so packets of
// different channels interleave only at TLAST. A beat is offered (src_wal_valid) only while
// wal_src_desc of its channel is high and the channel does not drain; a new beat waits a
// random time (k_src_pct per cycle), and once offered it stays offered until taken unless
// wal_src_desc falls or the channel drains (the port's classification withdraws it then).
// Drain: the packets of a draining channel are discarded (the rest of an open one up to its
// TLAST, and those not begun). Drop mode (set by the bench during halts): a packet whose
// first beat finds wal_src_desc low is dropped whole. Each taken beat goes to the reference
// model (taken_q) with its cycle. Copy mode (cp_mode), as the copy packer: a packet's
// beats are offered only once its descriptor is loaded by the sequencer (the copy packer
// has bytes only of accepted descriptors), whatever wal_src_desc says, and stay offered
// until taken unless the channel drains; no drop mode.
module tb_wr_align_src
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import tb_wr_align_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
    output logic                   src_wal_valid,
    output in_beat_t               src_wal_beat,
    input  logic                   wal_src_ready,
    input  logic      [NUM_CH-1:0] wal_src_desc
);

  logic        have_q;
  logic        gap_ok_q;
  in_beat_t    beat_q;
  longint      last_take;
  int unsigned n_withdrawn;

  assign src_wal_beat = beat_q;
  logic cp_ok;  // copy mode: the head packet's descriptor is loaded

  always_comb begin
    cp_ok = 1'b0;
    if (pkt_q.size() > 0) begin
      if (desc_tab.exists(pkt_q[0].desc_id)) cp_ok = desc_tab[pkt_q[0].desc_id].loaded;
    end
  end

  assign src_wal_valid = have_q && gap_ok_q && (cp_mode ? cp_ok : wal_src_desc[beat_q.chan]) &&
      !ctl_all_cmd[beat_q.chan].drain;

  task automatic take_beat();
    tb_pkt       p;
    int unsigned c;
    taken_t      t;
    p = pkt_q[0];
    c = p.chan;
    if (src_wal_beat !== p.beats[p.next]) fail("source: offered beat is not the packet's beat");
    t.beat   = p.beats[p.next];
    t.cyc    = cyc;
    t.pkt_id = int'(p.id);
    taken_q[c].push_back(t);
    if (p.first_cyc < 0) p.first_cyc = cyc;
    p.last_cyc    = cyc;
    last_take     = cyc;
    src_in_pkt[c] = !t.beat.last;
    n_taken++;
    p.next++;
    if (p.next == p.beats.size()) void'(pkt_q.pop_front());
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      have_q   <= 1'b0;
      gap_ok_q <= 1'b0;
      beat_q   <= '0;
      last_take   = -1;
      n_withdrawn = 0;
      for (int c = 0; c < NUM_CH; c++) src_in_pkt[c] = 1'b0;
    end else begin
      bit moved;
      moved = 1'b0;
      if (src_wal_valid && wal_src_ready) begin
        take_beat();
        moved = 1'b1;
      end else if (have_q && gap_ok_q && !src_wal_valid) n_withdrawn++;
      // drain: discard the channel's packets
      while (1) begin
        int i;
        i = -1;
        foreach (pkt_q[k]) if (i < 0 && ctl_all_cmd[pkt_q[k].chan].drain) i = k;
        if (i < 0) break;
        if (i == 0) moved = 1'b1;
        src_in_pkt[pkt_q[i].chan] = 1'b0;
        unsupply(pkt_q[i].chan, pkt_q[i].id);
        n_drained_pkts++;
        pkt_q.delete(i);
      end
      // drop mode: a first beat that finds no descriptor drops its packet
      while (!cp_mode && pkt_q.size() > 0 && pkt_q[0].next == 0 && drop_mode[pkt_q[0].chan] &&
             !wal_src_desc[pkt_q[0].chan]) begin
        unsupply(pkt_q[0].chan, pkt_q[0].id);
        n_dropped_pkts++;
        void'(pkt_q.pop_front());
        moved = 1'b1;
      end
      have_q <= pkt_q.size() > 0;
      if (pkt_q.size() > 0) beat_q <= pkt_q[0].beats[pkt_q[0].next];
      if (moved || !gap_ok_q) gap_ok_q <= $urandom_range(99) < k_src_pct;
    end
  end

endmodule
