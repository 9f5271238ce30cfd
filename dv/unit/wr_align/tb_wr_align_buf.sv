// tb_wr_align_buf: write-buffer share of the write aligner unit bench (specification: write
// engine, write buffer; fixed ports and rules between aligner and buffer).
// A free list of the share's slots (random initial order), slots held per channel from
// allocation to release against a per-channel credit limit; buf_wal_free, buf_wal_slot and
// buf_wal_credit are registered and include every allocation up to the previous cycle (and,
// at k_free_hold per mille, no slot is shown free for a cycle). A data slot is released a
// random 1 to k_rel_max+1 cycles after its completion (its W beats), a null or drop slot 1
// to 4 cycles after. A memory image per slot, filled with random bits at allocation.
// Checks: an allocation only with buf_wal_free and the channel's credit, of the shown slot,
// never for a draining channel; writes only into a slot allocated (in this cycle or
// before) and not completed; a data slot is allocated with its first write, its completion
// has exactly the beats of its bytes written; a null slot is allocated and completed in one
// cycle without a write; a drop only for a draining channel, other completions never while
// the channel drains; the completion's channel is the allocation's. A channel that holds an
// open slot (allocated in an earlier cycle, not completed) is busy. Completions go to the
// reference model (tb_wr_align_pkg ev_q) with the slot image. The share is the one of the
// instance under test (share_base, share_slots); when the bench switches instances (cp_mode,
// with every slot free) the free list is rebuilt from the new share.
module tb_wr_align_buf
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import tb_wr_align_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  chan_cmd_t   [ NUM_CH-1:0] ctl_all_cmd,
    output logic                      buf_wal_free,
    output logic        [WSLOT_W-1:0] buf_wal_slot,
    output logic        [ NUM_CH-1:0] buf_wal_credit,
    input  logic                      wal_buf_alloc,
    input  logic        [   CH_W-1:0] wal_buf_alloc_chan,
    input  logic                      wal_buf_wr_valid,
    input  wbuf_wr_t                  wal_buf_wr,
    input  logic                      wal_buf_done_valid,
    input  wslot_done_t               wal_buf_done,
    input  logic        [ NUM_CH-1:0] wal_busy
);

  typedef struct {
    int unsigned slot;
    longint      cyc;
  } rel_t;

  int unsigned free_q                                                         [$];
  rel_t        rel_q                                                          [$];
  int unsigned n_allocs;
  int unsigned n_stall_cyc;  // cycles with no free slot shown or a credit low
  bit          mode_q;  // cp_mode the free list was built for

  function automatic bit in_share(input int unsigned s);
    return s >= share_base && s < share_base + share_slots;
  endfunction

  task automatic do_alloc();
    int unsigned ch;
    int unsigned s;
    ch = int'(wal_buf_alloc_chan);
    s  = int'(buf_wal_slot);
    if (ch >= NUM_CH) begin
      fail($sformatf("allocation for channel %0d out of range", ch));
      return;
    end
    if (!buf_wal_free) fail($sformatf("channel %0d: allocation without a free slot", ch));
    if (!buf_wal_credit[ch]) fail($sformatf("channel %0d: allocation without credit", ch));
    if (ctl_all_cmd[ch].drain) fail($sformatf("channel %0d: allocation while draining", ch));
    if (!buf_wal_free || free_q.size() == 0) return;
    if (!in_share(s) || slots[s].alloc || int'(free_q[0]) != s) begin
      fail($sformatf(
           {
             "channel %0d: allocation of slot %0d, which is not the free slot shown ",
             "(%0d, allocated %0b)"
           },
           ch,
           s,
           free_q[0],
           slots[s].alloc
           ));
      return;
    end
    void'(free_q.pop_front());
    held[ch]++;
    n_allocs++;
    slots[s].alloc        = 1'b1;
    slots[s].done         = 1'b0;
    slots[s].chan         = ch;
    slots[s].alloc_cyc    = cyc;
    slots[s].first_wr_cyc = -1;
    slots[s].written      = '0;
    for (int k = 0; k < BURST_BEATS; k++) slots[s].img[k] = rand_word();
  endtask

  task automatic do_write();
    int unsigned s;
    s = int'(wal_buf_wr.slot);
    if (!in_share(s) || !slots[s].alloc || slots[s].done) begin
      fail($sformatf("write of beat %0d into slot %0d, which is not open", wal_buf_wr.beat, s));
      return;
    end
    slots[s].img[wal_buf_wr.beat]     = wal_buf_wr.data;
    slots[s].written[wal_buf_wr.beat] = 1'b1;
    if (slots[s].first_wr_cyc < 0) slots[s].first_wr_cyc = cyc;
  endtask

  task automatic do_done();
    int unsigned                   s;
    int unsigned                   ch;
    wslot_meta_t                   m;
    int unsigned                   nb;
    logic        [BURST_BEATS-1:0] want;
    ev_t                           ev;
    s = int'(wal_buf_done.slot);
    m = wal_buf_done.meta;
    if (!in_share(s) || !slots[s].alloc || slots[s].done) begin
      fail($sformatf("completion of slot %0d, which is not open: %s", s, meta_str(m)));
      return;
    end
    ch = slots[s].chan;
    if (int'(m.chan) != ch) begin
      fail($sformatf("slot %0d allocated for channel %0d completed for channel %0d", s, ch, m.chan
           ));
    end
    ev.skip = 1'b0;
    if (m.drop) begin
      if (!ctl_all_cmd[ch].drain)
        fail($sformatf("channel %0d: drop slot %0d without drain", ch, s));
      n_drops++;
    end else begin
      if (ctl_all_cmd[ch].drain) begin
        fail($sformatf("channel %0d: slot %0d completed while draining (%s)", ch, s, meta_str(m)));
        ev.skip = 1'b1;
      end
      if (m.bytes == 0) begin
        if (slots[s].alloc_cyc != cyc || slots[s].written != '0) begin
          fail($sformatf(
               "channel %0d: null slot %0d allocated in cycle %0d, written %b",
               ch,
               s,
               slots[s].alloc_cyc,
               slots[s].written
               ));
        end
      end else begin
        nb = meta_beats(m);
        if (m.bytes > BURST_BYTES || nb > BURST_BEATS) begin
          fail($sformatf("channel %0d: slot %0d of %0d beats: %s", ch, s, nb, meta_str(m)));
          nb = BURST_BEATS;
        end
        want = '0;
        for (int k = 0; k < int'(nb); k++) want[k] = 1'b1;
        if (slots[s].written != want) begin
          fail($sformatf(
               "channel %0d: slot %0d completed with beats %b written, its bytes need %b",
               ch,
               s,
               slots[s].written,
               want
               ));
        end
        if (slots[s].first_wr_cyc != slots[s].alloc_cyc) begin
          fail($sformatf(
               "channel %0d: slot %0d allocated in cycle %0d, first written in %0d",
               ch,
               s,
               slots[s].alloc_cyc,
               slots[s].first_wr_cyc
               ));
        end
      end
    end
    ev.is_drain = 1'b0;
    ev.chan     = ch;
    ev.cyc      = cyc;
    ev.slot     = s;
    ev.meta     = m;
    ev.img      = slots[s].img;
    ev_q.push_back(ev);
    slots[s].done = 1'b1;
    if (m.drop || m.bytes == 0) rel_q.push_back('{slot: s, cyc: cyc + 1 + $urandom_range(3)});
    else
      rel_q.push_back('{slot: s, cyc: cyc + 1 + ((k_rel_max == 0) ? 0 : $urandom_range(k_rel_max))
                      });
  endtask

  task automatic do_release();
    rel_t keep[$];
    foreach (rel_q[i]) begin
      if (rel_q[i].cyc <= cyc) begin
        int unsigned s;
        s = rel_q[i].slot;
        held[slots[s].chan]--;
        slots[s].alloc = 1'b0;
        slots[s].done  = 1'b0;
        free_q.push_back(s);
      end else keep.push_back(rel_q[i]);
    end
    rel_q = keep;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      int unsigned order[$];
      order.delete();
      free_q.delete();
      rel_q.delete();
      for (int s = 0; s < WBUF_SLOTS; s++) begin
        slots[s].alloc = 1'b0;
        slots[s].done  = 1'b0;
      end
      for (int s = share_base; s < share_base + share_slots; s++) order.push_back(s);
      order.shuffle();
      free_q = order;
      mode_q = cp_mode;
      for (int c = 0; c < NUM_CH; c++) held[c] = 0;
      n_allocs    = 0;
      n_stall_cyc = 0;
      buf_wal_free   <= 1'b0;
      buf_wal_slot   <= WSLOT_W'($urandom);
      buf_wal_credit <= '0;
    end else begin
      // a switch of the instance under test: the new share's slots are free
      if (mode_q != cp_mode) begin
        int unsigned order[$];
        if (rel_q.size() != 0 || free_q.size() != SHARE_SLOTS) begin
          fail("buffer model: instance switched with slots held");
        end
        order.delete();
        for (int s = share_base; s < share_base + share_slots; s++) order.push_back(s);
        order.shuffle();
        free_q = order;
        rel_q.delete();
        mode_q = cp_mode;
      end
      // an open slot from an earlier cycle keeps its channel busy
      for (int s = share_base; s < share_base + share_slots; s++) begin
        if (slots[s].alloc && !slots[s].done && slots[s].alloc_cyc < cyc &&
            !wal_busy[slots[s].chan]) begin
          fail($sformatf(
               "channel %0d: slot %0d is open and the channel is not busy", slots[s].chan, s));
        end
      end
      if (!buf_wal_free || buf_wal_credit != '1) n_stall_cyc++;
      if (wal_buf_alloc) do_alloc();
      if (wal_buf_wr_valid) do_write();
      if (wal_buf_done_valid) do_done();
      do_release();
      buf_wal_free <= free_q.size() > 0 && !($urandom_range(999) < k_free_hold);
      buf_wal_slot <= (free_q.size() > 0) ? WSLOT_W'(free_q[0]) : WSLOT_W'($urandom);
      for (int c = 0; c < NUM_CH; c++) buf_wal_credit[c] <= held[c] < credit_lim[c];
    end
  end

endmodule
