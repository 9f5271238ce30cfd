// ut_model_chan: reference-model state of one channel.
// Software-visible setup (ring, completion ring, direction, error and interrupt settings),
// the chain being built, the expected descriptors (in ring order, one record each) and the
// expected egress packets (closed chains with bytes), both consumed by the scoreboards in
// order. A halt, an error-halt or a drain relaxes the expectations from a point on
// (ut_exp_mode_e); a drain's null close retires the open packet as a prefix
// (drain_closed()); flush() forgets them (abort, core reset). Interrupt prediction counts
// IRQ-flagged completions against the coalescing count.
// Write side (S2MM): the descriptors that take the channel's ingress bytes (wq, ring order,
// the head receiving), the ingress beats not yet placed (in_q), the expected write bursts
// in the channel's AW order (wb_q, consumed by the memory scoreboard), drop mode and the
// drops it predicts (CNT_DROPS: whole packets whose first beat finds no descriptor), and
// the hold of a halt (no new descriptor takes bytes
// until the next start).
class ut_model_chan;
  int chan;
  // setup
  longint unsigned ring_base;
  int ring_log2;
  longint unsigned cpl_base;
  dir_e dir = DIR_MM2S;
  bit cont_on_err;
  bit irq_en;
  bit msi_en;
  longint unsigned msi_addr;
  bit [31:0] msi_data;
  int coal_count = 1;
  int coal_timer;
  // expectations
  ut_exp_desc exp_q[$];  // records still to come, in order
  ut_exp_pkt pkt_q[$];  // packets still to come, in order (closed only)
  ut_exp_pkt open_pkt;  // chain being built (SOP seen, EOP not yet)
  bit chain_open;
  int desc_seq;
  int pkt_seq;
  ut_exp_mode_e mode = UT_EXP_STRICT;
  bit cut;  // a halt or a drain closed a packet early: nothing more follows
  int drain_closes;  // packets a drain closed with a null beat
  // interrupts
  int irq_flagged;  // IRQ-flagged completions predicted
  int msi_expected;  // MSI writes predicted (coalescing by count)
  // write side (S2MM)
  ut_exp_desc wq[$];  // S2MM descriptors not yet ended, ring order
  ut_in_beat in_q[$];  // ingress beats waiting for a descriptor
  ut_exp_wburst wb_q[$];  // expected write bursts, AW order
  int wb_seq;
  bit drop_mode;
  logic [3:0] attr_cache = 4'h3;  // AXI_ATTR of the channel's data-port bursts
  logic [2:0] attr_prot = 3'h0;  // reset values of AXI_ATTR
  logic [3:0] attr_qos = 4'h0;
  bit dropping;  // the rest of the ingress packet at the head of in_q is dropped
  bit in_pkt_open;  // the last beat sent had no TLAST: the next beat continues its packet
  int drops_expected;  // beats dropped in drop mode (CNT_DROPS)
  int in_pkts;  // ingress packets sent to the channel
  bit wr_hold;  // halted: no descriptor takes bytes until the next start
  // statistics
  int descs_predicted;
  int pkts_predicted;

  function new(int chan);
    this.chan = chan;
  endfunction

  function int ring_entries();
    return 1 << ring_log2;
  endfunction

  // Completion ring address range of the channel.
  function bit in_cpl_ring(longint unsigned addr);
    return addr >= cpl_base && addr < cpl_base + 64'(16 * ring_entries());
  endfunction

  // Descriptors from the oldest not yet recorded on may now stay unaccepted.
  function void relax(ut_exp_mode_e m);
    if (m == UT_EXP_DRAIN || mode == UT_EXP_STRICT) mode = m;
    foreach (exp_q[i]) exp_q[i].optional = 1'b1;
    if (open_pkt != null) begin
      foreach (open_pkt.descs[i]) open_pkt.descs[i].optional = 1'b1;
    end
  endfunction

  // Relax from the descriptor after seq on (error-halt: later descriptors may not run).
  function void relax_after(int seq);
    if (mode == UT_EXP_STRICT) mode = UT_EXP_HALT;
    foreach (exp_q[i]) if (exp_q[i].seq > seq) exp_q[i].optional = 1'b1;
  endfunction

  // Descriptors posted after a relaxation are optional too (they may never be accepted).
  function bit relaxed();
    return mode != UT_EXP_STRICT;
  endfunction

  // A drain closed packet p (the oldest expected) with a null beat after the first at of
  // its bytes, which the egress scoreboard matched as its prefix. The packet is retired;
  // nothing of the drained descriptors is expected at egress afterwards (until flush()),
  // and no descriptor whose bytes were not all sent may have a record.
  function void drain_closed(ut_exp_pkt p, int at);
    p.cut_off = at;
    cut       = 1'b1;
    drain_closes++;
    pkt_q.delete();
    foreach (exp_q[i]) exp_q[i].optional = 1'b1;
  endfunction

  function void flush();
    exp_q.delete();
    pkt_q.delete();
    open_pkt     = null;
    chain_open   = 1'b0;
    mode         = UT_EXP_STRICT;
    cut          = 1'b0;
    irq_flagged  = 0;
    msi_expected = 0;
    wq.delete();
    in_q.delete();
    wb_q.delete();
    dropping    = 1'b0;
    in_pkt_open = 1'b0;
    wr_hold     = 1'b0;
  endfunction

  // Everything still expected may be left out (used by the end-of-test check).
  function bit all_optional(output string why);
    foreach (exp_q[i]) begin
      if (!exp_q[i].optional) begin
        why = $sformatf("missing record: %s", exp_q[i].sprint());
        return 1'b0;
      end
    end
    foreach (pkt_q[i]) begin
      foreach (pkt_q[i].descs[j]) begin
        if (!pkt_q[i].descs[j].optional) begin
          why = $sformatf("missing packet: %s", pkt_q[i].sprint());
          return 1'b0;
        end
      end
    end
    why = "";
    return 1'b1;
  endfunction
endclass
