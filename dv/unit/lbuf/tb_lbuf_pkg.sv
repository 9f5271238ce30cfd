// tb_lbuf_pkg: reference functions and shared scoreboard state of the unit bench of the
// read engine and the landing buffer (tb_lbuf).
// The memory pattern gives every byte address its own value, computed from all address
// bits; a keyhole (FIFO window) returns a different word on every beat. Expected values are
// computed here from the burst commands the bench issues and from the responses its memory
// model returns, never from the design. Every burst command gets a serial number; its
// record lives in a ring of records indexed by the serial. Channels are MM2S (egress
// consumer) or MM2MM (copy consumer); the four packet orders (egress bulk, egress latency
// class, copy bulk, copy latency class) with the one copy head mark over both copy orders,
// the three landing-slot pools (latency reserve, egress pool, copy pool:
// specification, copy path), the copy-pool slots lent to egress bursts (at most LEND_SLOTS,
// specification: scheduler, lending) and each channel's bank phase are modelled here. No
// logic.
package tb_lbuf_pkg;
  import ut_cfg_pkg::*;
  import ut_pkg::*;

  localparam int CMD_RING = 4096;  // records kept; far above the bursts alive at once
  localparam int MAX_PRINT = 10;  // error lines printed
  // packet orders
  localparam int ORD_BULK = 0;  // egress bulk order
  localparam int ORD_LAT = 1;  // egress latency-class order
  localparam int ORD_CP = 2;  // bulk copy order
  localparam int ORD_CP_LAT = 3;  // latency-class copy order
  localparam int N_ORD = 4;
  // landing-slot pools a slot is charged to at allocation
  localparam int POOL_LAT = 0;  // latency reserve
  localparam int POOL_EG = 1;  // egress pool
  localparam int POOL_CP = 2;  // copy pool
  localparam int N_POOL = 3;
  // Copy-pool slots egress bursts may borrow while no channel is MM2MM (specification:
  // scheduler, lending): the copy pool less its head reserve and one slot more.
  localparam int LEND_SLOTS = LBUF_CP_SLOTS - (HEAD_RESERVE + 1);
  // Write-queue bounds of the landing buffer page (write-queue bound): R writes pending in
  // one bank, and in all banks together.
  localparam int WQ_BANK_BOUND = (NUM_CH + 1) / 2;
  localparam int WQ_ALL_BOUND = 2 * WQ_BANK_BOUND;

  // One burst command and what the bench has seen of it.
  typedef struct {
    rd_cmd_t     cmd;
    bit          null_burst;
    int unsigned ar_seq;      // number of this burst among the channel's ARs
    int unsigned beats;       // AR beats (0 for a null burst)
    logic [63:0] word_addr;   // address of the first data word
    int          slot;        // landing slot given at allocation (-1 before)
    longint      alloc_cyc;   // cycle of the allocation
    int unsigned r_beats;     // R beats seen
    bit          r_err_seen;  // a failing beat was seen
    err_e        r_err;       // code of the first failing beat
    longint      r_done_cyc;  // cycle of the last R handshake (-1 before)
    int unsigned land_beats;  // beats passed to the landing buffer
    longint      land_cyc;    // cycle the last beat was passed (-1 before)
    bit          cancelled;   // cancelled by a drain before its AR: no AR, no beats
    int unsigned rot;         // bank rotation: the channel's bank phase at allocation
    int          pool;        // pool charged at allocation (-1 before)
    longint      wr_cyc;      // cycle the array model wrote the last beat (-1 before)
    int unsigned wr_beats;    // beats the array model has written
  } cmd_rec_t;

  // A packet order entry of the bench's model. An entry of a channel that drains is dead:
  // the buffer hides it at the head and removes it itself (landing buffer page, Packet
  // order).
  typedef struct {
    int unsigned chan;
    longint      push_cyc;
    bit          dead;
  } pkt_rec_t;

  // ---------------------------------------------------------------- shared state
  longint cyc;  // rising edges since the start
  int unsigned err_count;
  string first_err;
  cmd_rec_t cmds[CMD_RING];
  int unsigned slot_q[NUM_CH][$];  // serials in each channel's list order
  int unsigned ar_q[NUM_CH][$];  // serials waiting for their AR
  int unsigned r_q[NUM_CH][$];  // serials waiting for R beats
  int unsigned land_q[NUM_CH][$];  // serials waiting for landing beats
  pkt_rec_t pkt_q[N_ORD][$];  // the packet orders (ORD_*)
  bit pkt_open[NUM_CH];  // pkt_first issued, pkt_last not yet
  bit chan_copy[NUM_CH];  // MM2MM channel: its bursts carry copy = 1
  int held[NUM_CH];  // slots held, by the bench's count
  int pool_used[N_POOL];  // slots charged to each pool, by the bench's count
  int lent_used;  // of the copy pool's, slots held by egress bursts (lent)
  int lent_max;  // most lent slots held at once
  int unsigned bank_phase[NUM_CH];  // beats allocated to the channel, modulo LBUF_BANKS
  int lat_last_push = -1;  // channel of the last push into the latency order (head mark)
  // The copy head mark, one for both copy orders (landing buffer, copy mark): the channel
  // holding it (-1: none), the copy order of its entry, and the cycle it last changed.
  int cp_mark = -1;
  int cp_mark_ord = ORD_CP;
  longint cp_mark_cyc = -100;
  int unsigned stress_quota[NUM_CH];  // bank stress: packets the channel may still start
  bit stress_stream[NUM_CH];  // bank stress: the channel sends long packets
  int unsigned stress_bursts[NUM_CH];  // bursts of such a packet (0: STREAM_BURSTS)
  longint pop_cyc = -1;  // cycle of the pops counted in popped_now
  int popped_now[N_POOL];  // slots of each pool popped in cycle pop_cyc
  int lent_popped_now;  // of those, lent copy-pool slots
  int slot_owner[LBUF_SLOTS];  // serial holding the slot, -1 when free
  bit slot_drained[LBUF_SLOTS];  // held by a drained burst, freed by the buffer
  longint last_event_cyc;  // last allocation, pop or packet pop
  bit chan_drain[NUM_CH];  // drain command, as driven
  int unsigned n_issued;  // burst commands issued
  int unsigned n_slots_read;  // slots consumed with all beats checked
  int unsigned n_beats_read;
  int unsigned n_cp_slots_read;  // of those, by the copy consumer
  int unsigned n_cp_beats_read;
  int unsigned n_cp_issued;  // copy bursts issued
  int unsigned n_cp_lat;  // copy bursts of the latency class
  int unsigned n_cp_lat_pkts;  // latency copy packets the copy consumer took
  int unsigned n_cp_lat_hidden;  // cycles the latency copy head was checked hidden by the mark
  int unsigned n_cp_mark_lat;  // copy marks given to a latency copy head
  int unsigned n_cp_head_res;  // copy bursts issued on the copy head reserve
  int unsigned n_lat_overflow;  // latency-class bursts charged to a consumer pool
  int unsigned n_lent;  // egress bursts charged to the copy pool (lent)
  int unsigned n_charge_checks;  // allocations whose charge was compared with the buffer's
  int unsigned n_one_beat;  // one-beat bursts
  int unsigned n_cp_drains;  // drains of copy channels
  int unsigned n_wr_queued;  // R writes queued by the array model (behind a read or a write)
  int unsigned max_bank_q;  // most writes pending in one bank (array model)
  int unsigned max_all_q;  // most writes pending in all banks (array model)
  int unsigned n_err_slots;  // consumed slots with a failing code
  int unsigned n_null;
  int unsigned n_fixed;
  int unsigned n_drains;
  int unsigned n_ignored_pops;  // pops sent for draining channels
  int unsigned n_dead_pops;  // dead packet entries removed by the buffer
  int unsigned n_head_res;  // bulk bursts issued on the head reserve
  int unsigned n_lat_res;  // latency-class bursts issued on the reserve
  int unsigned n_multi_err;  // failing beats after a first of another code
  int unsigned n_cancel;  // commands cancelled by a drain (bench's expectation)
  int unsigned cancel_exp[NUM_CH];  // cancels expected in the channel's current drain
  int unsigned cancel_seen[NUM_CH];  // cancels the read engine reported in it

  // ---------------------------------------------------------------- reporting
  function automatic void fail(input string msg);
    if (err_count == 0) first_err = $sformatf("cycle %0d: %s", cyc, msg);
    if (err_count < MAX_PRINT) $display("ERROR: cycle %0d: %s", cyc, msg);
    err_count++;
  endfunction

  // ---------------------------------------------------------------- memory pattern
  function automatic logic [7:0] mem_byte(input logic [63:0] a);
    logic [63:0] x;
    x = a ^ 64'h5851_F42D_4C95_7F2D;
    x = x * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 31);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    return x[63:56] ^ x[7:0];
  endfunction

  // Data word at a word address of ordinary memory.
  function automatic logic [DATA_W-1:0] mem_word(input logic [63:0] word_addr);
    logic [DATA_W-1:0] w;
    for (int i = 0; i < DATA_BYTES; i++) w[8*i+:8] = mem_byte(word_addr + 64'(i));
    return w;
  endfunction

  // Word of beat 'beat' of the ar_seq-th burst of channel 'chan' read from a keyhole.
  function automatic logic [DATA_W-1:0] fifo_word(
      input logic [63:0] word_addr, input int unsigned chan, input int unsigned ar_seq,
      input int unsigned beat);
    logic [DATA_W-1:0] w;
    logic [      63:0] k;
    k = {8'hA5, 8'(chan), 24'(ar_seq), 8'(beat), 16'h0};
    for (int i = 0; i < DATA_BYTES; i++) begin
      w[8*i+:8] = mem_byte(word_addr + 64'(i)) ^ mem_byte(k + 64'(i));
    end
    return w;
  endfunction

  // Error code of a failing read response (specification: error codes).
  function automatic err_e resp_code(input logic [1:0] resp);
    case (resp)
      AXI_RESP_DECERR:                  return ERR_RD_DECODE;
      AXI_RESP_SLVERR, AXI_RESP_EXOKAY: return ERR_RD_SLAVE;
      default:                          return ERR_OK;
    endcase
  endfunction

  // Lanes of beat 'beat' that carry bytes of a burst.
  function automatic logic [DATA_BYTES-1:0] beat_lanes(
      input int unsigned first_lane, input int unsigned bytes, input int unsigned beat);
    logic        [DATA_BYTES-1:0] m;
    int unsigned                  pos;
    for (int j = 0; j < DATA_BYTES; j++) begin
      pos  = beat * DATA_BYTES + j;
      m[j] = (pos >= first_lane) && (pos < first_lane + bytes);
    end
    return m;
  endfunction

  function automatic int unsigned ring(input int unsigned serial);
    return serial % CMD_RING;
  endfunction

  function automatic int unsigned pool_size(input int p);
    case (p)
      POOL_LAT: return LAT_SLOTS;
      POOL_EG:  return LBUF_EG_SLOTS;
      default:  return LBUF_CP_SLOTS;
    endcase
  endfunction

  // Bank of beat b of a slot with rotation rot (landing buffer, array organization).
  function automatic int unsigned beat_bank(input int unsigned rot, input int unsigned b);
    return (rot + b) % LBUF_BANKS;
  endfunction

  // The record at ring index i is an egress burst charged to the copy pool (lent).
  function automatic bit is_lent(input int unsigned i);
    return cmds[i].pool == POOL_CP && !cmds[i].cmd.copy;
  endfunction

  // A slot leaves the channel's list: its pool charge returns.
  function automatic void release_slot(input int unsigned serial);
    int unsigned i;
    i = ring(serial);
    held[cmds[i].cmd.chan]--;
    if (cmds[i].pool >= 0) pool_used[cmds[i].pool]--;
    if (is_lent(i)) lent_used--;
  endfunction

  // A consumer pop in this cycle: the slot is free from the next cycle on, so an allocation
  // in this cycle still finds it charged (pop_cyc, popped_now).
  function automatic void pop_release(input int unsigned serial);
    int unsigned i;
    i = ring(serial);
    if (pop_cyc != cyc) begin
      pop_cyc = cyc;
      for (int p = 0; p < N_POOL; p++) popped_now[p] = 0;
      lent_popped_now = 0;
    end
    if (cmds[i].pool >= 0) popped_now[cmds[i].pool]++;
    if (is_lent(i)) lent_popped_now++;
    release_slot(serial);
  endfunction

  // Slots charged to pool p as an allocation in this cycle sees them.
  function automatic int pool_used_now(input int p);
    return pool_used[p] + ((pop_cyc == cyc) ? popped_now[p] : 0);
  endfunction

  // Lent copy-pool slots as an allocation in this cycle sees them.
  function automatic int lent_used_now();
    return lent_used + ((pop_cyc == cyc) ? lent_popped_now : 0);
  endfunction

  // A drained slot charged to the latency reserve is not yet known to be freed: the charge
  // of a new latency-class burst (reserve or consumer pool) would be ambiguous.
  function automatic bit lat_charge_unknown();
    for (int sl = 0; sl < LBUF_SLOTS; sl++) begin
      if (slot_drained[sl] && slot_owner[sl] >= 0 && cmds[ring(slot_owner[sl])].pool == POOL_LAT)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int count_chan(input pkt_rec_t q[$], input int unsigned chan);
    int n;
    n = 0;
    foreach (q[i]) if (q[i].chan == chan) n++;
    return n;
  endfunction

endpackage
