// tb_wr_align_seq: plan source of the write aligner unit bench, as the sequencer's write
// side behaves at its interface (specification: unit interfaces, write side; sequencer,
// write contexts, plan queue and writer handshake, cut, drain).
// Per channel: descriptors load from tb_wr_align_pkg supply_q into a write context while
// accept is high (no halt, no drain), the tag flipping at each load (the first load after
// reset has tag 0), and only when no queued plan carries the new tag; the context gives its
// plans one every two cycles at most (plus a random delay) into a WPLAN_DEPTH queue; the
// head is shown from flops (seq_wal_plan_valid, seq_wal_plan with channel and attr added),
// an invalid head carries random bits. seq_wal_desc = context valid or queue not empty.
// A pop removes the head (the next plan is shown in the next cycle at the earliest). A cut
// visible in cycle X removes, at the end of X, the queued plans and the context of its tag.
// Drain clears the context, the queue and the descriptors not yet loaded at every edge.
// Checks: a pop only of a shown plan, never in a cycle in which the channel's cut is visible
// and never while the channel drains. Pops and cuts are recorded for the reference model;
// a cut records the descriptor its tag names (-1 when it names none).
module tb_wr_align_seq
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import tb_wr_align_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
    output logic      [NUM_CH-1:0] seq_wal_plan_valid,
    output wr_cmd_t   [NUM_CH-1:0] seq_wal_plan,
    output logic      [NUM_CH-1:0] seq_wal_desc,
    input  logic      [NUM_CH-1:0] wal_seq_pop,
    input  logic      [NUM_CH-1:0] wal_seq_cut,
    input  logic      [NUM_CH-1:0] wal_seq_cut_tag
);

  typedef struct {
    int unsigned desc_id;
    int unsigned idx;
    wr_cmd_t     cmd;
  } qent_t;

  qent_t       pq       [NUM_CH] [$];
  bit          ctx_valid[NUM_CH];
  int unsigned ctx_desc [NUM_CH];
  int unsigned ctx_next [NUM_CH];
  bit          tag_q    [NUM_CH];
  longint      next_gen [NUM_CH];

  function automatic bit queued_tag(input int unsigned c, input bit tag);
    foreach (pq[c][i]) if (pq[c][i].cmd.tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic wr_cmd_t rand_cmd();
    wr_cmd_t                        w;
    logic    [$bits(wr_cmd_t)+31:0] r;
    for (int i = 0; i < ($bits(wr_cmd_t) + 31) / 32; i++) r[32*i+:32] = $urandom;
    w = r[$bits(wr_cmd_t)-1:0];
    return w;
  endfunction

  // Removes the plans and the context of the descriptor a cut names.
  task automatic do_cut(input int unsigned c, input bit tag);
    cut_ev_t e;
    qent_t   keep[$];
    e.desc_id = -1;
    e.tag     = tag;
    e.cyc     = cyc;
    foreach (pq[c][i]) begin
      if (pq[c][i].cmd.tag == tag) begin
        if (e.desc_id < 0) e.desc_id = int'(pq[c][i].desc_id);
      end else keep.push_back(pq[c][i]);
    end
    pq[c] = keep;
    if (ctx_valid[c] && desc_tab[ctx_desc[c]].tag == tag) begin
      if (e.desc_id < 0) e.desc_id = int'(ctx_desc[c]);
      ctx_valid[c] = 1'b0;
    end
    cut_q[c].push_back(e);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        pq[c].delete();
        ctx_valid[c] = 1'b0;
        tag_q[c]     = 1'b1;
        next_gen[c]  = 0;
      end
      seq_wal_plan_valid <= '0;
      seq_wal_desc       <= '0;
      for (int c = 0; c < NUM_CH; c++) seq_wal_plan[c] <= rand_cmd();
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        bit drain;
        bit accept;
        drain  = ctl_all_cmd[c].drain;
        accept = !ctl_all_cmd[c].halt && !drain;
        if (wal_seq_pop[c]) begin
          if (!seq_wal_plan_valid[c] || pq[c].size() == 0) begin
            fail($sformatf("channel %0d: pop with no plan shown", c));
          end else begin
            qent_t e;
            if (wal_seq_cut[c]) fail($sformatf("channel %0d: pop in the cycle of its cut", c));
            if (drain) fail($sformatf("channel %0d: pop while draining", c));
            e = pq[c].pop_front();
            popped_q[c].push_back('{desc_id: e.desc_id, idx: e.idx, cyc: cyc});
            n_pops++;
          end
        end
        if (wal_seq_cut[c] && !drain) do_cut(c, wal_seq_cut_tag[c]);
        if (drain) begin
          pq[c].delete();
          ctx_valid[c] = 1'b0;
          supply_q[c].delete();
        end
        // load a descriptor into the write context
        if (!ctx_valid[c] && accept && supply_q[c].size() > 0 && !queued_tag(
                c, !tag_q[c]
            ) && $urandom_range(
                99
            ) < k_load_pct) begin
          int unsigned id;
          id                  = supply_q[c].pop_front();
          tag_q[c]            = !tag_q[c];
          desc_tab[id].tag    = tag_q[c];
          desc_tab[id].loaded = 1'b1;
          ctx_valid[c]        = 1'b1;
          ctx_desc[c]         = id;
          ctx_next[c]         = 0;
          next_gen[c]         = cyc + 1;
          loaded_q[c].push_back(id);
        end
        // the context gives its next plan
        if (ctx_valid[c] && pq[c].size() < WPLAN_DEPTH && cyc >= next_gen[c]) begin
          qent_t  e;
          tb_desc d;
          plan_t  p;
          d               = desc_tab[ctx_desc[c]];
          p               = d.plans[ctx_next[c]];
          e.desc_id       = d.id;
          e.idx           = ctx_next[c];
          e.cmd.chan      = CH_W'(c);
          e.cmd.addr      = ADDR_W'(p.addr);
          e.cmd.bytes     = BBYTES_W'(p.bytes);
          e.cmd.fixed     = p.fixed;
          e.cmd.desc_last = p.desc_last;
          e.cmd.tag       = d.tag;
          e.cmd.attr      = chan_attr[c];
          pq[c].push_back(e);
          ctx_next[c]++;
          if (ctx_next[c] == d.plans.size()) ctx_valid[c] = 1'b0;
          next_gen[c] = cyc + 2 + ((k_plan_dly == 0) ? 0 : $urandom_range(k_plan_dly));
        end
        seq_wal_plan_valid[c] <= pq[c].size() > 0;
        seq_wal_plan[c]       <= (pq[c].size() > 0) ? pq[c][0].cmd : rand_cmd();
        seq_wal_desc[c]       <= ctx_valid[c] || pq[c].size() > 0;
      end
    end
  end

endmodule
