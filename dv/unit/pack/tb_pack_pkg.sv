// tb_pack_pkg: shared state and helper functions of the unit bench of the packer
// (tb_pack).
// The bench posts bursts (landing slots with metadata and data) as the sequencer, read
// engine and landing buffer would; every posted slot also extends the expected byte stream
// of its channel, the read code of each byte's descriptor up to that byte (the code of the
// descriptor's first failing read beat, from that beat's bytes on) and the descriptor the
// byte belongs to, its descriptor ends and codes, and its packet's record. The expected packed beats follow from
// that byte stream alone (specification: packer, packer to egress port, copy path), never
// from the design. copy_mode selects the copy packer (ut_pack with COPY = 1): one copy
// descriptor per packet in the copy order, no latency-class order; cl_lane the latency copy
// lane's instance (every slot latency class, read enable high), else the bulk copy lane's
// (no latency-class slot, read enable low at random). Every slot but a bulk copy slot shows
// its leading written beats (wbeats); a latency-class slot may be read as they land, an
// egress bulk slot so only in a read stream (cut-through). No logic.
package tb_pack_pkg;
  import ut_cfg_pkg::*;
  import ut_pkg::*;

  localparam int MAX_PRINT = 10;  // error lines printed
  localparam int SEL_BULK = 1;  // bulk packet order
  localparam int SEL_LAT = 2;  // latency-class packet order

  // One burst waiting to be posted (issued by the sequencer).
  typedef struct {
    int unsigned                        pkt_id;
    slot_meta_t                         meta;
    logic [BURST_BEATS-1:0][DATA_W-1:0] data;
    int unsigned                        land_dly;  // cycles from allocation to ready
  } burst_t;

  // One landing slot of the model.
  typedef struct {
    bit busy;
    int unsigned chan;
    int unsigned pkt_id;
    slot_meta_t meta;
    logic [BURST_BEATS-1:0][DATA_W-1:0] data;
    logic [LBANK_W-1:0] rot;  // bank of beat 0 (channel's bank phase)
    longint ready_cyc;  // first cycle the slot shows ready
    // latency-class slot: first cycle a head register shows beat k written (non-decreasing
    // in k; the last beat's is ready_cyc)
    longint wr_cyc[BURST_BEATS];
    int unsigned nbeats;
    int unsigned beats_read;
  } slot_t;

  // One packet order entry of the model.
  typedef struct {
    int unsigned chan;
    bit          lat;
    int unsigned n_linked;     // slots of the packet posted
    int unsigned n_popped;     // slots of the packet popped
    bit          last_popped;  // the pkt_last slot was popped
    bit          popped;       // the entry was popped from its order (before the packet ends)
    bit          dead;         // its channel drained: hidden at the head, removed by the buffer
  } ent_t;

  // Expected packet of a channel, in the order of the channel's packets.
  typedef struct {
    int unsigned id;
    bit          lat;
    longint      start;      // absolute index of its first byte in the channel's stream
    int unsigned size;       // bytes posted so far
    longint      final_cyc;  // cycle its end became known (pkt_last or close); -1 before
    bit          trunc;      // ended by a halt (closing beat expected)
    bit          null_end;   // ended by a null slot
    int unsigned beats;      // beats accepted by the sink
    longint      first_cyc;  // cycle of the first accepted beat
    longint      last_cyc;
  } exp_pkt_t;

  // A descriptor end in a channel's byte stream.
  typedef struct {
    longint abs_idx;  // absolute index of the descriptor's last byte
    err_e   code;     // first code other than ERR_OK among its slots
  } dend_t;

  // A packet whose beats have all been accepted.
  typedef struct {
    int unsigned id;
    int unsigned chan;
    int unsigned beats;
    longint      first_cyc;
    longint      last_cyc;
  } done_t;

  // ---------------------------------------------------------------- shared state
  longint cyc;  // rising edges since the start
  int unsigned err_count;
  string first_err;
  burst_t pend_q[NUM_CH][$];  // bursts accepted, not yet posted
  slot_t slots[LBUF_SLOTS];
  int unsigned list_q[NUM_CH][$];  // slot lists in order
  int unsigned free_q[$];
  int unsigned bulk_q[$];  // packet ids of the bulk order
  int unsigned lat_q[$];  // packet ids of the latency-class order
  ent_t ents[int unsigned];
  exp_pkt_t exp_pkts[NUM_CH][$];
  logic [7:0] exp_bytes[NUM_CH][$];
  err_e exp_err[NUM_CH][$];  // per expected byte: its descriptor's code up to that byte
  int unsigned exp_desc[NUM_CH][$];  // per expected byte: its descriptor's number
  int unsigned desc_num[NUM_CH];  // number of the descriptor being posted
  dend_t dend_q[NUM_CH][$];
  longint posted[NUM_CH];  // bytes posted (absolute stream index)
  longint sent[NUM_CH];  // bytes accepted by the sink
  longint last_link_cyc[NUM_CH];
  int unsigned last_link_bytes[NUM_CH];
  err_e desc_code[NUM_CH];  // code of the descriptor being posted
  done_t done_q[$];
  bit halt_req[NUM_CH];  // the test asks for a halt
  bit halt_on[NUM_CH];  // acceptance stopped: halt driven
  bit drain_flag[NUM_CH];  // drain driven (from the next cycle)
  int trunc_pending[NUM_CH];  // packet id cut by a halt, waiting for its bursts
  bit in_pkt[NUM_CH];  // the channel's sender is inside a packet
  int unsigned hold_left[NUM_CH];  // cycles of no posting left once no slot is posted
  int unsigned next_pkt_id;
  bit copy_mode;  // the copy packer is under test (+UT_PACK_COPY)
  // with copy_mode, the latency copy lane's instance (+UT_PACK_CL): every slot of the order
  // is latency class and its read enable is tied high; without it the bulk copy lane's
  // instance: no latency-class slot, lbuf_pack_rd_en low in random runs of cycles
  bit cl_lane;
  int unsigned k_rd_en_pct;  // cycles starting with lbuf_pack_rd_en high (100: tied high)
  int unsigned n_cut_reads;  // reads of a slot that was not ready
  int unsigned n_cut_bulk;  // those of a bulk (not latency-class) slot
  int unsigned n_cut_wbeats[BURST_BEATS + 1];  // those reads by the leading beats written
  int unsigned n_rd_en_waits;  // cycles a readable beat in its bank waited for the read enable
  // knobs
  int unsigned k_ready_pct;  // sink ready probability
  int unsigned k_long_pm;  // per 100,000 cycles: a sink stall of thousands of cycles
  int unsigned force_stall;  // the test asks the sink for a stall of this many cycles
  int unsigned k_stall_pm;  // per mille of cycles starting a long sink stall
  int unsigned k_post_pct;  // probability of a posting in a cycle
  int unsigned k_land_max;  // cycles from allocation to ready, at most
  int unsigned k_err_pm;  // per mille of bursts with a failing code
  int unsigned k_blim;  // burst length limit in beats
  int unsigned k_credit;  // slots a channel may hold (the current packet may take more)
  int unsigned k_gap_max;  // cycles between descriptor acceptances, at most
  bit k_trace_gaps;  // print idle stream cycles inside packets
  // statistics
  int unsigned n_slots_posted;
  int unsigned n_beats_read;
  int unsigned n_beats_out;
  int unsigned n_pkts_done;
  int unsigned n_closes;  // packets closed after a halt
  int unsigned n_null;  // packets ended by a null slot
  int unsigned n_fixed;
  int unsigned n_drains;
  int unsigned n_drop_pops;  // entries of draining channels popped by the packer
  int unsigned n_dead_pops;  // dead entries removed by the landing-buffer model
  int unsigned n_overtakes;  // latency-class packets selected before an older bulk one
  int unsigned n_multi_end;  // beats ending two descriptors or more
  int unsigned n_err_ends;  // descriptor ends with a code other than ERR_OK
  int unsigned n_desc_ends;
  int unsigned n_err_beats;  // beats with a sticky code other than ERR_OK
  int unsigned n_err_clean;  // beats with ERR_OK after a failing slot of another descriptor
  int unsigned n_err_mid;  // beats whose code starts at a lane other than 0
  int unsigned n_err_mid_slot;  // failing slots whose failing beat is not their first
  int unsigned n_long_stalls;  // sink stalls of thousands of cycles
  int unsigned n_bank_waits;  // cycles a ready head beat was not in the consumer's bank
  int unsigned n_planes;  // descriptors of more than one plane
  bit lane_seen[DATA_BYTES];  // first lanes of first slots of packets
  bit gather_seen[PREFETCH + 1];  // packets of n descriptors with slots

  // ---------------------------------------------------------------- reporting
  function automatic void fail(input string msg);
    if (err_count == 0) first_err = $sformatf("cycle %0d: %s", cyc, msg);
    if (err_count < MAX_PRINT) $display("ERROR: cycle %0d: %s", cyc, msg);
    err_count++;
  endfunction

  // ---------------------------------------------------------------- slot geometry
  // Beats of a slot (specification: egress packer, beats of a slot).
  function automatic int unsigned slot_beats(input int unsigned first_lane,
                                             input int unsigned bytes);
    if (bytes == 0) return 0;
    return (first_lane + bytes - 1) / DATA_BYTES + 1;
  endfunction

  // Valid lanes of beat k of a slot: lo and hi, inclusive.
  function automatic void beat_lanes(input int unsigned first_lane, input int unsigned bytes,
                                     input int unsigned k, output int unsigned lo,
                                     output int unsigned hi);
    int unsigned span;
    span = first_lane + bytes - 1;
    lo   = (k == 0) ? first_lane : 0;
    hi   = (k == span / DATA_BYTES) ? span % DATA_BYTES : DATA_BYTES - 1;
  endfunction

  function automatic logic [DATA_W-1:0] rand_word();
    logic [DATA_W-1:0] w;
    for (int i = 0; i < DATA_W / 32; i++) w[32*i+:32] = $urandom;
    return w;
  endfunction

  function automatic int count_chan(input int unsigned q[$], input int unsigned chan);
    int n;
    n = 0;
    foreach (q[i]) if (ents[q[i]].chan == chan) n++;
    return n;
  endfunction

endpackage
