// tb_wr_align_pkg: shared state, the destination-walk model and the reference model of the
// unit bench of the write aligner (tb_wr_align).
// Descriptors are made by the bench with their write burst plans from an independent walk of
// the destination (specification: formats, block byte to address; sequencer, write plans).
// The reference model follows the specification of the write aligner (write engine, write
// aligner): it keeps, per channel, the beats the aligner took, the descriptors in load order
// and the plan in use, and predicts each completed slot lazily from that byte stream when the
// slot's completion is seen (bytes, address, FIXED, descriptor end, EOP, descriptor bytes,
// slot code, every byte at its beat and lane, and the address of every byte against the
// descriptor's walk), with the pop or cut that the slot implies. Halt null slots are placed
// by the pop or cut that carries them. Copy mode (cp_mode, the copy-writer instance): each
// packet is exactly one descriptor of full beats with its last beat on the descriptor's
// last byte, beats carry a sticky read code from a random byte on (src_err on that byte's
// beat with src_err_lane at its lane, then src_err from lane 0 on every later beat), and a
// slot's code is the first non-OK code of the bytes placed in it (keep_err as STREAM_FORMAT
// on every byte of its beat, else src_err on the bytes from src_err_lane on); a copy writer
// never makes a null slot. Nothing is taken from the design.
// No logic.
package tb_wr_align_pkg;
  import ut_cfg_pkg::*;
  import ut_pkg::*;

  localparam int MAX_PRINT = 12;  // error lines printed
  localparam int SHARE_BASE = 0;  // SLOT_BASE of the ingress-writer instance
  localparam int SHARE_SLOTS = WBUF_IN_SLOTS;  // SLOTS of the ingress-writer instance
  localparam int CP_SHARE_BASE = WBUF_IN_SLOTS;  // SLOT_BASE of the copy-writer instance
  localparam int CP_SHARE_SLOTS = WBUF_CP_SLOTS;  // SLOTS of the copy-writer instance
  localparam longint ADDR_MASK = (64'd1 << ADDR_W) - 1;
  localparam int EV_WAIT = 4;  // cycles a completion may wait for its pop or cut record

  // One write burst plan of the destination walk.
  typedef struct {
    longint      addr;       // first byte; the word address for a keyhole
    int unsigned bytes;
    bit          fixed;
    bit          desc_last;
  } plan_t;

  // A descriptor of the write side (S2MM destination fields only).
  class tb_desc;
    int unsigned id;
    int unsigned chan;
    int unsigned pkt_id;  // packet it was made for
    longint      addr;  // DST_ADDR
    int unsigned x_len;
    int unsigned y_count;
    int unsigned z_count;
    longint      y_stride;  // signed
    longint      z_stride;  // signed
    bit          keyhole;
    int unsigned blim;  // write burst limit in beats
    longint      total;  // X_LEN x Y_COUNT x Z_COUNT
    plan_t       plans                                    [$];
    bit          tag;  // given at load
    bit          loaded;  // loaded by the sequencer model
    longint      got;  // bytes received (model)
  endclass

  // A packet of the source, made for one channel.
  class tb_pkt;
    int unsigned id;
    int unsigned chan;
    in_beat_t    beats                                                  [$];
    int unsigned next;  // next beat to offer
    longint      first_cyc;  // cycle of its first taken beat, -1 before
    longint      last_cyc;
    int unsigned kind;  // how its end was placed (PK_*)
    int unsigned desc_id;  // copy mode: the packet's one descriptor
  endclass

  localparam int PK_EARLY = 0;  // inside its first descriptor
  localparam int PK_PLAN_END = 1;  // at a plan end that is not the descriptor's end
  localparam int PK_DESC_END = 2;  // exactly at its descriptor's end
  localparam int PK_SPAN = 3;  // over several descriptors
  localparam int PK_EMPTY = 4;  // one empty TLAST beat
  localparam int PK_RANDOM = 5;
  localparam int PK_KINDS = 6;

  // A beat taken by the aligner.
  typedef struct {
    in_beat_t beat;
    longint   cyc;
    int       pkt_id;
  } taken_t;

  // A pop of a shown plan, and a cut, as the plan source saw them.
  typedef struct {
    int unsigned desc_id;
    int unsigned idx;
    longint      cyc;
  } pop_ev_t;

  typedef struct {
    int     desc_id;  // -1: the tag named no descriptor of the channel
    bit     tag;
    longint cyc;
  } cut_ev_t;

  // A slot completion (or the first cycle of a drain) for the reference model.
  typedef struct {
    bit                                 is_drain;
    bit                                 skip;      // already reported by the buffer model
    int unsigned                        chan;
    longint                             cyc;
    int unsigned                        slot;
    wslot_meta_t                        meta;
    logic [BURST_BEATS-1:0][DATA_W-1:0] img;
  } ev_t;

  // One write-buffer slot of the model.
  typedef struct {
    bit                                 alloc;         // allocated, not yet released
    bit                                 done;
    int unsigned                        chan;
    longint                             alloc_cyc;
    longint                             first_wr_cyc;
    logic [BURST_BEATS-1:0]             written;
    logic [BURST_BEATS-1:0][DATA_W-1:0] img;
  } slot_t;

  // ---------------------------------------------------------------- shared state
  longint cyc;
  int unsigned err_count;
  string first_err;
  tb_desc desc_tab[int unsigned];
  int unsigned next_desc_id;
  int unsigned next_pkt_id;
  int unsigned supply_q[NUM_CH][$];  // descriptors not yet loaded (fetch order)
  int unsigned loaded_q[NUM_CH][$];  // loaded and not yet ended, in load order
  int unsigned cur_plan[NUM_CH];  // plan in use of the oldest loaded descriptor
  tb_pkt pkt_q[$];  // packets of the source, oldest first
  taken_t taken_q[NUM_CH][$];  // beats taken, not yet matched to slots
  int unsigned pos_off[NUM_CH];  // bytes of taken_q[c][0] already matched
  bit at_pkt_start[NUM_CH];  // matched position at a packet boundary
  bit src_in_pkt[NUM_CH];  // a taken beat opened a packet (no TLAST yet)
  pop_ev_t popped_q[NUM_CH][$];
  cut_ev_t cut_q[NUM_CH][$];
  ev_t ev_q[$];
  slot_t slots[WBUF_SLOTS];
  int unsigned held[NUM_CH];  // slots held, allocation to release
  longint halt_lo[NUM_CH];  // last halt interval seen (cycles)
  longint halt_hi[NUM_CH];
  int unsigned clone_ins[NUM_CH];  // where the next re-issued descriptor goes
  bit drop_mode[NUM_CH];
  bit halt_on[NUM_CH];
  bit drain_on[NUM_CH];
  // copy mode: the copy-writer instance is under test (its share, its source rules)
  bit cp_mode;
  int unsigned share_base;
  int unsigned share_slots;
  int unsigned k_cp_err_pct;  // copy descriptors with a read code from a random beat on
  int unsigned n_cp_code[16];  // copy slots per code
  int unsigned n_cp_pkts;
  int unsigned n_cp_mid_lane;  // copy descriptors whose read code starts at a lane above 0
  int unsigned n_cp_lane_clean;  // slots holding bytes of a coded beat before its code lane
  int unsigned n_cp_halt_done;  // copy descriptors completed with bytes while halted
  // knobs
  int unsigned k_src_pct;  // probability that a new beat is offered in a cycle
  int unsigned k_part_pct;  // partial beats before TLAST (keep_err)
  int unsigned k_holes_pct;  // TLAST beats with TKEEP holes (keep_err)
  int unsigned k_tail_pct;  // packets ending with an empty TLAST beat
  int unsigned k_fixed_pct;  // keyhole destinations
  int unsigned k_plan_dly;  // extra cycles between plans of a channel, at most
  int unsigned k_load_pct;  // probability of a descriptor load in a cycle
  int unsigned k_rel_max;  // cycles from completion to release of a data slot, at most
  int unsigned k_free_hold;  // per mille of cycles in which no slot is shown free
  int unsigned credit_lim[NUM_CH];
  axi_attr_t chan_attr[NUM_CH];
  // statistics and coverage
  int unsigned n_taken;
  int unsigned n_slots;
  int unsigned n_trim;
  int unsigned n_tail_null;  // empty TLAST nulls ending a descriptor that has bytes
  int unsigned n_zero_null;  // empty TLAST nulls of a descriptor without bytes
  int unsigned n_halt_pop;  // halt nulls of one-plan descriptors (popped)
  int unsigned n_halt_cut;  // halt nulls of longer descriptors (cut)
  int unsigned n_cuts;
  int unsigned n_pops;
  int unsigned n_drops;
  int unsigned n_fmt_bytes;  // STREAM_FORMAT slots from bytes of keep_err beats
  int unsigned n_fmt_empty;  // STREAM_FORMAT slots from an empty beat only
  int unsigned n_fixed;
  int unsigned n_eop0;  // descriptor ends with EOP 0 (the packet continues)
  int unsigned n_eop1;
  int unsigned n_desc_ends;
  int unsigned n_clones;
  int unsigned n_dropped_pkts;
  int unsigned n_drained_pkts;
  int unsigned n_multi_slot_beats;  // beats whose bytes went to more than one slot
  int unsigned n_pkt_kind[PK_KINDS];
  bit lane_seen[DATA_BYTES];  // first lanes of INCR data slots

  // ---------------------------------------------------------------- reporting
  function automatic void fail(input string msg);
    if (err_count == 0) first_err = $sformatf("cycle %0d: %s", cyc, msg);
    if (err_count < MAX_PRINT) $display("ERROR: cycle %0d: %s", cyc, msg);
    err_count++;
  endfunction

  function automatic logic [DATA_W-1:0] rand_word();
    logic [DATA_W-1:0] w;
    for (int i = 0; i < DATA_W / 32; i++) w[32*i+:32] = $urandom;
    return w;
  endfunction

  function automatic longint lmin(input longint a, input longint b);
    return (a < b) ? a : b;
  endfunction

  // ---------------------------------------------------------------- destination walk
  // Address of byte k of a descriptor's block (specification: formats): row
  // r = (k div X_LEN) mod Y_COUNT of plane p = k div (X_LEN x Y_COUNT) at offset
  // o = k mod X_LEN, at DST_ADDR + p x Z_STRIDE + r x Y_STRIDE + o; a keyhole uses the word
  // address for every byte.
  function automatic longint byte_addr(input tb_desc d, input longint k);
    longint o;
    longint r;
    longint p;
    if (d.keyhole) return d.addr & ~longint'(DATA_BYTES - 1);
    o = k % d.x_len;
    r = (k / d.x_len) % d.y_count;
    p = k / (longint'(d.x_len) * d.y_count);
    return (d.addr + p * d.z_stride + r * d.y_stride + o) & ADDR_MASK;
  endfunction

  // Write burst plans (specification: sequencer, write plans): INCR bytes = min(bytes to the
  // next 4 KB boundary, bytes to the next burst-limit boundary, bytes left in the row); a
  // keyhole gives plans of min(limit, bytes left in the descriptor) at the word address.
  function automatic void make_plans(input tb_desc d);
    longint lim;
    longint a;
    longint left;
    longint n;
    plan_t  p;
    lim = longint'(d.blim) * DATA_BYTES;
    d.plans.delete();
    if (d.keyhole) begin
      left = d.total;
      while (left > 0) begin
        n = lmin(lim, left);
        p = '{
            addr: d.addr & ~longint'(DATA_BYTES - 1),
            bytes: n,
            fixed: 1'b1,
            desc_last: (n == left)
        };
        d.plans.push_back(p);
        left -= n;
      end
      return;
    end
    for (int unsigned pl = 0; pl < d.z_count; pl++) begin
      for (int unsigned r = 0; r < d.y_count; r++) begin
        a    = (d.addr + longint'(pl) * d.z_stride + longint'(r) * d.y_stride) & ADDR_MASK;
        left = d.x_len;
        while (left > 0) begin
          n = lmin(lmin(4096 - (a % 4096), lim - (a % lim)), left);
          p = '{
              addr: a,
              bytes: n,
              fixed: 1'b0,
              desc_last: (n == left) && (r == d.y_count - 1) && (pl == d.z_count - 1)
          };
          d.plans.push_back(p);
          a = (a + n) & ADDR_MASK;
          left -= n;
        end
      end
    end
  endfunction

  function automatic int unsigned rand_blim();
    int unsigned b;
    int          r;
    r = $urandom_range(99);
    if (r < 10) b = 1;
    else if (r < 30) b = 2;
    else if (r < 55) b = 4;
    else b = 8;
    return (b > BURST_BEATS) ? BURST_BEATS : b;
  endfunction

  // A stride: rows apart, overlapping, or backwards.
  function automatic longint rand_stride(input longint span);
    int r;
    r = $urandom_range(99);
    if (r < 45) return span + $urandom_range(2 * DATA_BYTES);
    if (r < 75) return -(span + $urandom_range(2 * DATA_BYTES));
    return longint'($urandom_range(4 * DATA_BYTES)) - 2 * DATA_BYTES;
  endfunction

  function automatic tb_desc new_desc(input int unsigned c, input int unsigned pkt_id);
    tb_desc d;
    int     r;
    d         = new();
    d.id      = next_desc_id++;
    d.chan    = c;
    d.pkt_id  = pkt_id;
    d.keyhole = $urandom_range(99) < k_fixed_pct;
    d.blim    = rand_blim();
    d.y_count = 1;
    d.z_count = 1;
    r         = $urandom_range(99);
    if (r < 20) d.x_len = $urandom_range(DATA_BYTES, 1);
    else if (r < 30) begin
      d.x_len   = $urandom_range(4, 1);
      d.y_count = $urandom_range(4, 1);
    end else if (r < 55) d.x_len = $urandom_range(4 * DATA_BYTES, DATA_BYTES);
    else if (r < 75) d.x_len = $urandom_range(3 * BURST_BYTES, BURST_BYTES / 2);
    else begin
      d.x_len   = $urandom_range(2 * DATA_BYTES, 1);
      d.y_count = $urandom_range(4, 2);
      d.z_count = $urandom_range(2, 1);
    end
    d.y_stride = rand_stride(d.x_len);
    d.z_stride = rand_stride(longint'(d.x_len) + 4 * DATA_BYTES);
    if ($urandom_range(3) == 0) d.z_stride = d.z_stride * 7;
    // middle of the address space, so that no walk leaves it; some rows end near 4 KB
    d.addr = (64'd1 << (ADDR_W - 1)) + (longint'($urandom_range(1 << 16)) << 6);
    if ($urandom_range(3) == 0) d.addr = d.addr - longint'($urandom_range(2 * BURST_BYTES));
    else if ($urandom_range(3) != 0) d.addr = d.addr + $urandom_range(DATA_BYTES - 1);
    d.total = longint'(d.x_len) * d.y_count * d.z_count;
    d.tag   = 1'b0;
    d.got   = 0;
    make_plans(d);
    desc_tab[d.id] = d;
    return d;
  endfunction

  function automatic tb_desc clone_desc(input tb_desc s);
    tb_desc d;
    d              = new();
    d.id           = next_desc_id++;
    d.chan         = s.chan;
    d.pkt_id       = s.pkt_id;
    d.addr         = s.addr;
    d.x_len        = s.x_len;
    d.y_count      = s.y_count;
    d.z_count      = s.z_count;
    d.y_stride     = s.y_stride;
    d.z_stride     = s.z_stride;
    d.keyhole      = s.keyhole;
    d.blim         = s.blim;
    d.total        = s.total;
    d.tag          = 1'b0;
    d.got          = 0;
    d.plans        = s.plans;
    desc_tab[d.id] = d;
    return d;
  endfunction

  // ---------------------------------------------------------------- packets
  // Beats of a packet of len bytes (lane-0 packed, as the ingress port gives them): full
  // beats, and with k_part_pct beats of 0 to DATA_BYTES-1 bytes before TLAST (keep_err);
  // the TLAST beat carries the rest, with TKEEP holes (keep_err) at k_holes_pct; tail adds
  // an empty TLAST beat.
  function automatic void make_beats(input tb_pkt p, input longint len, input bit tail,
                                     input bit full_only);
    longint      rem;
    int unsigned cnt;
    in_beat_t    b;
    rem = len;
    while (rem > 0) begin
      if (!full_only && $urandom_range(99) < k_part_pct) cnt = $urandom_range(DATA_BYTES - 1);
      else cnt = DATA_BYTES;
      if (cnt > rem) cnt = int'(rem);
      rem -= cnt;
      b.data         = rand_word();
      b.count        = CNT_W'(cnt);
      b.chan         = CH_W'(p.chan);
      b.last         = (rem == 0) && !tail;
      b.src_err      = ERR_OK;
      b.src_err_lane = '0;
      if (b.last) b.keep_err = (cnt < DATA_BYTES) && ($urandom_range(99) < k_holes_pct);
      else b.keep_err = (cnt < DATA_BYTES);
      p.beats.push_back(b);
    end
    if (tail || len == 0) begin
      b.data         = rand_word();
      b.count        = '0;
      b.chan         = CH_W'(p.chan);
      b.last         = 1'b1;
      b.keep_err     = $urandom_range(99) < 25;
      b.src_err      = ERR_OK;
      b.src_err_lane = '0;
      p.beats.push_back(b);
    end
  endfunction

  // A packet for channel c with the descriptors it ends in: the end placed inside the first
  // descriptor, at a plan end, at the descriptor end, over several descriptors, an empty
  // packet, or anywhere. An empty TLAST beat after an exact descriptor end needs one more
  // descriptor (it ends with 0 bytes and EOP 1).
  function automatic tb_pkt new_pkt(input int unsigned c);
    tb_pkt       p;
    tb_desc      ds   [$];
    tb_desc      d;
    longint      len;
    longint      sum;
    int          r;
    int unsigned k;
    bit          tail;
    p           = new();
    p.id        = next_pkt_id++;
    p.chan      = c;
    p.next      = 0;
    p.first_cyc = -1;
    p.last_cyc  = -1;
    d           = new_desc(c, p.id);
    ds.push_back(d);
    r = $urandom_range(99);
    if (r < 20 && d.total > 1) begin
      p.kind = PK_EARLY;
      len    = $urandom_range(int'(d.total) - 1, 1);
    end else if (r < 34 && d.plans.size() > 1) begin
      p.kind = PK_PLAN_END;
      k      = $urandom_range(d.plans.size() - 2);
      len    = 0;
      for (int unsigned i = 0; i <= k; i++) len += d.plans[i].bytes;
    end else if (r < 48) begin
      p.kind = PK_DESC_END;
      len    = d.total;
    end else if (r < 75) begin
      p.kind = PK_SPAN;
      k      = $urandom_range(4, 2);
      sum    = d.total;
      for (int unsigned i = 1; i < k; i++) begin
        d = new_desc(c, p.id);
        ds.push_back(d);
        if (i < k - 1) sum += d.total;
      end
      case ($urandom_range(
          2
      ))
        0:       len = sum + d.total;
        1:       len = sum + d.plans[0].bytes;
        default: len = sum + $urandom_range(int'(d.total), 1);
      endcase
    end else if (r < 80) begin
      p.kind = PK_EMPTY;
      len    = 0;
    end else begin
      p.kind = PK_RANDOM;
      len    = $urandom_range(2 * BURST_BYTES, 1);
      sum    = d.total;
      while (sum < len) begin
        d = new_desc(c, p.id);
        ds.push_back(d);
        sum += d.total;
      end
    end
    tail = (len > 0) && ($urandom_range(99) < k_tail_pct);
    sum  = 0;
    foreach (ds[i]) sum += ds[i].total;
    if (tail && len == sum) ds.push_back(new_desc(c, p.id));
    make_beats(p, len, tail, 1'b0);
    foreach (ds[i]) supply_q[c].push_back(ds[i].id);
    n_pkt_kind[p.kind]++;
    return p;
  endfunction

  // Beats of a copy descriptor of len bytes: full beats, the rest in the last, no keep_err.
  function automatic void cp_beats(input tb_pkt p, input longint len);
    make_beats(p, len, 1'b0, 1'b1);
    foreach (p.beats[i]) p.beats[i].keep_err = 1'b0;
  endfunction

  // A copy packet for channel c (specification: copy path, copy packer to write engine):
  // one descriptor, its bytes in full beats with the rest in the last beat, last on the
  // descriptor's last byte, no keep_err; from a random byte on (k_cp_err_pct of the
  // descriptors) every byte carries one read code (sticky, as the packer's err and
  // err_lane: the byte's beat has the code from its lane, the later beats from lane 0).
  function automatic tb_pkt new_cp_pkt(input int unsigned c);
    tb_pkt  p;
    tb_desc d;
    err_e   code;
    int     k;
    p           = new();
    p.id        = next_pkt_id++;
    p.chan      = c;
    p.next      = 0;
    p.first_cyc = -1;
    p.last_cyc  = -1;
    p.kind      = PK_DESC_END;
    d           = new_desc(c, p.id);
    p.desc_id   = d.id;
    cp_beats(p, d.total);
    if ($urandom_range(99) < k_cp_err_pct) begin
      code = $urandom_range(1) ? ERR_RD_SLAVE : ERR_RD_DECODE;
      k    = $urandom_range(p.beats.size() - 1);
      for (int i = k; i < p.beats.size(); i++) p.beats[i].src_err = code;
      if ($urandom_range(1)) begin
        p.beats[k].src_err_lane = LANE_W'($urandom_range(int'(p.beats[k].count) - 1));
        if (p.beats[k].src_err_lane != '0) n_cp_mid_lane++;
      end
    end
    supply_q[c].push_back(d.id);
    n_cp_pkts++;
    return p;
  endfunction

  // Code of a beat's bytes: keep_err as STREAM_FORMAT, else the beat's read code.
  function automatic err_e beat_code(input in_beat_t b);
    return b.keep_err ? ERR_STREAM_FORMAT : b.src_err;
  endfunction

  // Code of bytes off .. off+n-1 (n > 0) of a beat: keep_err covers every byte, a read
  // code the bytes from src_err_lane on.
  function automatic err_e span_code(input in_beat_t b, input int unsigned off,
                                     input int unsigned n);
    if (b.keep_err) return ERR_STREAM_FORMAT;
    if (b.src_err != ERR_OK && off + n - 1 >= int'(b.src_err_lane)) return b.src_err;
    return ERR_OK;
  endfunction

  function automatic err_e first_code(input err_e older, input err_e newer);
    return (older != ERR_OK) ? older : newer;
  endfunction

  function automatic int find_pkt(input int unsigned id);
    foreach (pkt_q[i]) if (pkt_q[i].id == id) return i;
    return -1;
  endfunction

  // Remove the descriptors of a packet that the sequencer has not loaded.
  function automatic void unsupply(input int unsigned c, input int unsigned pkt_id);
    int unsigned keep[$];
    foreach (supply_q[c][i])
    if (desc_tab[supply_q[c][i]].pkt_id != pkt_id) keep.push_back(supply_q[c][i]);
    supply_q[c] = keep;
  endfunction

  // ---------------------------------------------------------------- slot geometry
  function automatic int unsigned meta_beats(input wslot_meta_t m);
    int unsigned lo;
    if (m.bytes == 0) return 0;
    lo = m.fixed ? 0 : int'(m.addr[LANE_W-1:0]);
    return (lo + int'(m.bytes) - 1) / DATA_BYTES + 1;
  endfunction

  // ---------------------------------------------------------------- reference model
  // Forget everything of a channel (first cycle of a drain): its descriptors, plans in use,
  // pops, cuts and the bytes taken but not yet in a slot.
  function automatic void reset_chan(input int unsigned c);
    loaded_q[c].delete();
    taken_q[c].delete();
    popped_q[c].delete();
    cut_q[c].delete();
    cur_plan[c]     = 0;
    pos_off[c]      = 0;
    at_pkt_start[c] = 1'b1;
  endfunction

  function automatic string meta_str(input wslot_meta_t m);
    return $sformatf(
        "chan %0d addr %0h bytes %0d fixed %0b drop %0b end %0b eop %0b desc_bytes %0d err %0d",
        m.chan,
        m.addr,
        m.bytes,
        m.fixed,
        m.drop,
        m.desc_end,
        m.desc_eop,
        m.desc_bytes,
        m.pre_err
    );
  endfunction

  // End the oldest loaded descriptor of c.
  function automatic void end_desc(input int unsigned c, input bit eop);
    void'(loaded_q[c].pop_front());
    cur_plan[c] = 0;
    n_desc_ends++;
    if (eop) n_eop1++;
    else n_eop0++;
  endfunction

  // A null slot with EOP 0 and no bytes: a halt ended the channel's oldest descriptor, which
  // must have received no byte, with no packet of the channel in progress when the aligner
  // decided it (the cycle of its pop, or the cycle before its cut).
  function automatic bit match_halt_null(input ev_t ev, input bit late);
    int unsigned c;
    tb_desc      d;
    bit          need_pop;
    longint      t;
    int          pi;
    c        = ev.chan;
    d        = desc_tab[loaded_q[c][0]];
    need_pop = d.plans[cur_plan[c]].desc_last;
    if (need_pop && popped_q[c].size() == 0 || !need_pop && cut_q[c].size() == 0) begin
      if (!late) return 1'b0;
      fail($sformatf(
           "channel %0d: halt null slot %0d of descriptor %0d without its %s",
           c,
           ev.slot,
           d.id,
           need_pop ? "pop" : "cut"
           ));
      end_desc(c, 1'b0);
      return 1'b1;
    end
    if (need_pop) begin
      pop_ev_t e;
      e = popped_q[c].pop_front();
      t = e.cyc;
      if (e.desc_id != d.id || e.idx != cur_plan[c]) begin
        fail($sformatf(
             "channel %0d: halt null slot popped plan %0d of descriptor %0d, expected %0d of %0d",
             c,
             e.idx,
             e.desc_id,
             cur_plan[c],
             d.id
             ));
      end
    end else begin
      cut_ev_t e;
      e = cut_q[c].pop_front();
      t = e.cyc - 1;
      if (e.desc_id != int'(d.id)) begin
        fail($sformatf(
             "channel %0d: halt null slot of descriptor %0d came with a cut of %0d (tag %0b)",
             c,
             d.id,
             e.desc_id,
             e.tag
             ));
      end
    end
    n_slots++;
    if (cur_plan[c] != 0 || d.got != 0 || !at_pkt_start[c] || pos_off[c] != 0) begin
      fail($sformatf(
           {
             "channel %0d: halt null slot (EOP 0) of descriptor %0d, which has received %0d ",
             "bytes or whose packet is in progress"
           },
           c,
           d.id,
           d.got
           ));
    end else if (taken_q[c].size() > 0 && taken_q[c][0].cyc <= t) begin
      fail($sformatf(
           {
             "channel %0d: halt null slot decided in cycle %0d while the beat taken in cycle %0d ",
             "had opened a packet"
           },
           c,
           t,
           taken_q[c][0].cyc
           ));
    end
    if (!(halt_lo[c] >= 0 && halt_lo[c] <= t && t <= halt_hi[c])) begin
      fail($sformatf(
           {
             "channel %0d: null slot with EOP 0 decided in cycle %0d without halt ",
             "(last halt %0d..%0d)"
           },
           c,
           t,
           halt_lo[c],
           halt_hi[c]
           ));
    end
    if (!ev.meta.desc_end || ev.meta.desc_bytes != 0 || ev.meta.pre_err != ERR_OK) begin
      fail($sformatf(
           "channel %0d: halt null slot %0d: %s, expected desc_end, 0 bytes, ERR_OK",
           c,
           ev.slot,
           meta_str(
               ev.meta
           )
           ));
    end
    if (need_pop) n_halt_pop++;
    else n_halt_cut++;
    // the packet it was made for has not begun: a copy waits for the next run
    pi = find_pkt(d.pkt_id);
    if (pi >= 0 && pkt_q[pi].next == 0) begin
      tb_desc cl;
      cl = clone_desc(d);
      supply_q[c].insert(clone_ins[c], cl.id);
      clone_ins[c]++;
      n_clones++;
    end
    end_desc(c, 1'b0);
    return 1'b1;
  endfunction

  // Match one completed slot (not a drop) to the reference; returns 0 when the pop or cut
  // that the slot implies has not been seen yet (and late is not set).
  function automatic bit match_done(input ev_t ev, input bit late);
    int unsigned       c;
    tb_desc            d;
    plan_t             p;
    wslot_meta_t       m;
    int unsigned       bi;  // beat index in taken_q[c]
    int unsigned       off;
    longint            take;
    bit                pkt_end;
    bit                flag;
    bit                flag_bytes;
    err_e              code;
    bit                short_stream;
    bit                exp_end;
    bit                need_pop;
    bit                need_cut;
    bit                first_in_pkt;
    logic        [7:0] bytes                           [$];
    int unsigned       beat_of                         [$];
    c = ev.chan;
    m = ev.meta;
    if (loaded_q[c].size() == 0) begin
      fail($sformatf(
           "channel %0d: slot %0d completed (%s) with no descriptor loaded", c, ev.slot, meta_str(m)
           ));
      return 1'b1;
    end
    d = desc_tab[loaded_q[c][0]];
    p = d.plans[cur_plan[c]];
    if (cp_mode && m.bytes == 0) begin
      fail($sformatf("channel %0d: null slot %0d of the copy writer: %s", c, ev.slot, meta_str(m)));
    end
    if (m.bytes == 0 && !m.desc_eop) return match_halt_null(ev, late);
    // walk the taken byte stream for the plan in use
    bi           = 0;
    off          = pos_off[c];
    take         = 0;
    pkt_end      = 1'b0;
    flag         = 1'b0;
    flag_bytes   = 1'b0;
    code         = ERR_OK;
    short_stream = 1'b0;
    forever begin
      in_beat_t    b;
      int unsigned n;
      if (bi >= taken_q[c].size()) begin
        short_stream = 1'b1;
        break;
      end
      b = taken_q[c][bi].beat;
      if (int'(b.count) == 0) begin
        if (b.keep_err) flag = 1'b1;
        code = first_code(code, beat_code(b));
        bi++;
        off = 0;
        if (b.last) begin
          pkt_end = 1'b1;
          break;
        end
        continue;
      end
      n = int'(b.count) - off;
      if (longint'(n) > longint'(p.bytes) - take) n = p.bytes - int'(take);
      for (int unsigned i = 0; i < n; i++) begin
        bytes.push_back(b.data[8*(off+i)+:8]);
        beat_of.push_back(bi);
      end
      if (b.keep_err) begin
        flag       = 1'b1;
        flag_bytes = 1'b1;
      end
      if (n > 0) code = first_code(code, span_code(b, off, n));
      if (n > 0 && !b.keep_err && b.src_err != ERR_OK && span_code(b, off, n) == ERR_OK)
        n_cp_lane_clean++;
      take += n;
      off += n;
      if (off == int'(b.count)) begin
        bi++;
        off = 0;
        if (b.last) begin
          pkt_end = 1'b1;
          break;
        end
      end
      if (take == p.bytes) break;
    end
    if (take == 0 && !pkt_end) begin
      fail($sformatf(
           "channel %0d: slot %0d completed (%s) before any byte or TLAST for it was taken",
           c,
           ev.slot,
           meta_str(
               m
           )
           ));
      return 1'b1;
    end
    if (short_stream && !pkt_end && take < p.bytes) begin
      fail($sformatf(
           {
             "channel %0d: slot %0d completed (%s) with %0d bytes of its plan's %0d taken ",
             "and no TLAST"
           },
           c,
           ev.slot,
           meta_str(
               m
           ),
           take,
           p.bytes
           ));
    end
    exp_end  = pkt_end || (take == p.bytes && p.desc_last);
    need_pop = (take > 0) || p.desc_last;
    need_cut = pkt_end && !p.desc_last;
    if (need_pop && popped_q[c].size() == 0 || need_cut && cut_q[c].size() == 0) begin
      if (!late) return 1'b0;
    end
    n_slots++;
    // metadata
    if (int'(m.bytes) != take || m.desc_end != exp_end || m.desc_eop != pkt_end ||
        (exp_end && m.desc_bytes != BYTES_W'(d.got + take)) ||
        m.pre_err != code ||
        (take > 0 && (m.addr != ADDR_W'(p.addr) || m.fixed != p.fixed))) begin
      fail($sformatf(
           {
             "channel %0d: slot %0d: %s; expected bytes %0d addr %0h fixed %0b end %0b eop %0b ",
             "desc_bytes %0d err %0d (descriptor %0d, plan %0d of %0d)"
           },
           c,
           ev.slot,
           meta_str(
               m
           ),
           take,
           p.addr,
           p.fixed,
           exp_end,
           pkt_end,
           d.got + take,
           code,
           d.id,
           cur_plan[c],
           d.plans.size()
           ));
    end
    // bytes at their beats and lanes, and their addresses against the descriptor's walk
    begin
      int unsigned nbad;
      nbad = 0;
      foreach (bytes[i]) begin
        int unsigned       lane;
        int unsigned       beat;
        longint            a;
        logic        [7:0] got;
        if (m.fixed) begin
          beat = i / DATA_BYTES;
          lane = i % DATA_BYTES;
          a    = longint'(m.addr);
        end else begin
          beat = (int'(m.addr[LANE_W-1:0]) + i) / DATA_BYTES;
          lane = (int'(m.addr[LANE_W-1:0]) + i) % DATA_BYTES;
          a    = (longint'(m.addr) + i) & ADDR_MASK;
        end
        if (beat >= BURST_BEATS) begin
          fail($sformatf("channel %0d: slot %0d: byte %0d lies beyond the slot", c, ev.slot, i));
          break;
        end
        got = ev.img[beat][8*lane+:8];
        if ((got !== bytes[i] || a != byte_addr(d, d.got + i)) && nbad < 4) begin
          fail($sformatf(
               {
                 "channel %0d: slot %0d byte %0d (descriptor %0d byte %0d): %02h at address %0h ",
                 "(beat %0d lane %0d), expected %02h at %0h"
               },
               c,
               ev.slot,
               i,
               d.id,
               d.got + i,
               got,
               a,
               beat,
               lane,
               bytes[i],
               byte_addr(
                   d, d.got + i
               )
               ));
          nbad++;
        end
      end
    end
    // the pop and the cut the slot implies
    if (need_pop) begin
      if (popped_q[c].size() == 0) begin
        fail($sformatf(
             "channel %0d: slot %0d of plan %0d of descriptor %0d was never popped",
             c,
             ev.slot,
             cur_plan[c],
             d.id
             ));
      end else begin
        pop_ev_t e;
        e = popped_q[c].pop_front();
        if (e.desc_id != d.id || e.idx != cur_plan[c]) begin
          fail($sformatf(
               {
                 "channel %0d: slot %0d is plan %0d of descriptor %0d, the oldest popped plan is ",
                 "%0d of %0d"
               },
               c,
               ev.slot,
               cur_plan[c],
               d.id,
               e.idx,
               e.desc_id
               ));
        end
      end
    end
    if (need_cut) begin
      if (cut_q[c].size() == 0) begin
        fail($sformatf(
             "channel %0d: descriptor %0d ended before its last plan without a cut", c, d.id));
      end else begin
        cut_ev_t e;
        e = cut_q[c].pop_front();
        if (e.desc_id != int'(d.id)) begin
          fail($sformatf(
               "channel %0d: descriptor %0d ended early; the cut (tag %0b) named %0d",
               c,
               d.id,
               e.tag,
               e.desc_id
               ));
        end
        n_cuts++;
      end
    end
    // coverage
    if (take > 0 && take < p.bytes) n_trim++;
    if (take == 0) begin
      if (d.got > 0) n_tail_null++;
      else n_zero_null++;
    end
    if (cp_mode) n_cp_code[int'(m.pre_err)]++;
    if (cp_mode && take > 0 && exp_end && halt_lo[c] >= 0 && halt_hi[c] >= cyc - 2) begin
      n_cp_halt_done++;
    end
    if (flag_bytes) n_fmt_bytes++;
    else if (flag) n_fmt_empty++;
    if (p.fixed && take > 0) n_fixed++;
    if (!p.fixed && take > 0) lane_seen[p.addr%DATA_BYTES] = 1'b1;
    if (off != 0) n_multi_slot_beats++;
    // commit
    for (int unsigned i = 0; i < bi; i++) begin
      at_pkt_start[c] = taken_q[c][0].beat.last;
      void'(taken_q[c].pop_front());
    end
    if (off != 0) at_pkt_start[c] = 1'b0;
    pos_off[c] = off;
    d.got += take;
    if (exp_end) end_desc(c, pkt_end);
    else begin
      cur_plan[c]++;
      if (cur_plan[c] >= d.plans.size()) begin
        fail($sformatf(
             "channel %0d: descriptor %0d has no plan after plan %0d", c, d.id, cur_plan[c] - 1));
        end_desc(c, 1'b0);
      end
    end
    return 1'b1;
  endfunction

  // Work through the completions in order; a completion may wait EV_WAIT cycles for the
  // record of its pop or cut.
  function automatic void model_step();
    while (ev_q.size() > 0) begin
      ev_t ev;
      ev = ev_q[0];
      if (ev.is_drain) reset_chan(ev.chan);
      else if (!ev.skip && !ev.meta.drop) begin
        if (!match_done(ev, (cyc - ev.cyc) > EV_WAIT)) break;
      end
      void'(ev_q.pop_front());
    end
  endfunction

  function automatic bit ev_of_chan(input int unsigned c);
    foreach (ev_q[i]) if (ev_q[i].chan == c) return 1'b1;
    return 1'b0;
  endfunction

  // The channel holds a slot allocated and not yet completed.
  function automatic bit chan_open_slot(input int unsigned c);
    for (int s = share_base; s < share_base + share_slots; s++) begin
      if (slots[s].alloc && !slots[s].done && slots[s].chan == c) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The aligner holds an open descriptor of c by the model (bytes received or a plan used).
  function automatic bit chan_open_desc(input int unsigned c);
    if (loaded_q[c].size() == 0) return 1'b0;
    return desc_tab[loaded_q[c][0]].got > 0 || cur_plan[c] > 0;
  endfunction

endpackage
