// ut_wr_buf: write buffer: the ingress share's RAM (ut_ram_1r1w, WBUF_IN_SLOTS slots of
// BURST_BEATS words of DATA_W bits), its free list (ut_wr_free), slots held per channel
// against the channel's wr_credits, slot metadata and per-channel lists of complete slots
// in completion order (next pointers in flops, no search).
// Writer side: buf_wal_free, buf_wal_slot and buf_wal_credit come from flops and include
// every allocation up to the previous cycle; one allocation, one beat write and one slot
// completion per cycle. A completed slot is in its channel's list from the next cycle.
// Issue side: list status and head flags per channel from flops; the head slot and its
// metadata of iss_buf_pop_chan are looked up combinationally; a pop takes the head in that
// cycle. Frees: a popped null or drop slot, and a data slot after its last W beat is read
// (two per cycle); a freed slot can be allocated from the next cycle. W reads: rd_data
// the cycle after rd_en. The copy share adds a second RAM and free list (slot numbers
// WBUF_IN_SLOTS and up) and a read select registered with the read.
module ut_wr_buf
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_wr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // Only wr_credits of the configuration is read.
    // verilator lint_off UNUSEDSIGNAL
    input  chan_cfg_t   [ NUM_CH-1:0] regs_all_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // ingress writer (aligner) share
    output logic                      buf_wal_free,         // a slot can be allocated
    output logic        [WSLOT_W-1:0] buf_wal_slot,         // slot of that allocation
    output logic        [ NUM_CH-1:0] buf_wal_credit,       // may hold one more slot
    input  logic                      wal_buf_alloc,
    input  logic        [   CH_W-1:0] wal_buf_alloc_chan,
    input  logic                      wal_buf_wr_valid,
    input  wbuf_wr_t                  wal_buf_wr,
    input  logic                      wal_buf_done_valid,
    input  wslot_done_t               wal_buf_done,
    // complete-slot lists, issue side
    output logic        [ NUM_CH-1:0] buf_iss_ready,        // the list is not empty
    output logic        [ NUM_CH-1:0] buf_iss_null,         // its head slot is null
    output logic        [ NUM_CH-1:0] buf_iss_drop,         // its head slot is a drop
    input  logic                      iss_buf_pop,
    input  logic        [   CH_W-1:0] iss_buf_pop_chan,
    output logic        [WSLOT_W-1:0] buf_iss_head_slot,    // head of pop_chan's list
    output wslot_meta_t               buf_iss_head_meta,
    // frees
    input  logic                      iss_buf_free_valid,   // popped null or drop slot
    input  logic        [WSLOT_W-1:0] iss_buf_free_slot,
    input  logic                      iss_buf_wfree_valid,  // last W beat read
    input  logic        [WSLOT_W-1:0] iss_buf_wfree_slot,
    // W reads
    input  logic                      iss_buf_rd_en,
    input  logic        [WSLOT_W-1:0] iss_buf_rd_slot,
    input  logic        [ BEAT_W-1:0] iss_buf_rd_beat,
    output logic        [ DATA_W-1:0] buf_iss_rd_data,
    // status
    output logic        [ NUM_CH-1:0] buf_busy              // the channel holds slots
);

  // ---------------------------------------------------------------- sizes
  // Slots managed now: the ingress share (slot numbers 0 to WBUF_IN_SLOTS - 1).
  localparam int LSLOTS = WBUF_IN_SLOTS;
  localparam int LS_W = $clog2(LSLOTS);
  localparam int RAM_DEPTH = LSLOTS * BURST_BEATS;
  localparam int RAM_AW = LS_W + BEAT_W;
  localparam int FREE_CNT_W = $clog2(LSLOTS + 1);
  localparam int CMP_W = ((WBUF_CNT_W > CREDIT_W) ? WBUF_CNT_W : CREDIT_W) + 1;
  localparam logic [WBUF_CNT_W-1:0] ONE = WBUF_CNT_W'(1);

  if (LSLOTS < 2 || (LSLOTS & (LSLOTS - 1)) != 0) begin : g_chk_slots
    $fatal(1, "ut_wr_buf: WBUF_IN_SLOTS must be a power of two, at least 2");
  end
  if ((BURST_BEATS & (BURST_BEATS - 1)) != 0 || BURST_BEATS < 2) begin : g_chk_beats
    $fatal(1, "ut_wr_buf: BURST_BEATS must be a power of two, at least 2");
  end
  if (WBUF_IN_BASE != 0 || LSLOTS > WBUF_SLOTS) begin : g_chk_share
    $fatal(1, "ut_wr_buf: the ingress share must start at slot 0 and fit the buffer");
  end

  // Index of a slot of the ingress share in the per-slot arrays (the high bit of a slot
  // number selects the copy share, which is not built yet).
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [LS_W-1:0] sidx(logic [WSLOT_W-1:0] slot);
    return slot[LS_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------- RAM of the ingress share
  logic [RAM_AW-1:0] ram_wr_addr;
  logic [RAM_AW-1:0] ram_rd_addr;

  assign ram_wr_addr = {sidx(wal_buf_wr.slot), wal_buf_wr.beat};
  assign ram_rd_addr = {sidx(iss_buf_rd_slot), iss_buf_rd_beat};

  ut_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram_in (
      .clk    (clk),
      .wr_en  (wal_buf_wr_valid),
      .wr_addr(ram_wr_addr),
      .wr_data(wal_buf_wr.data),
      .rd_en  (iss_buf_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(buf_iss_rd_data)
  );

  // ---------------------------------------------------------------- free list
  logic [FREE_CNT_W-1:0] free_cnt;

  ut_wr_free #(
      .N    (LSLOTS),
      .BASE (WBUF_IN_BASE),
      .IDX_W(WSLOT_W)
  ) u_free_in (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc       (wal_buf_alloc),
      .head        (buf_wal_slot),
      .avail       (buf_wal_free),
      .free_a_valid(iss_buf_free_valid),
      .free_a_idx  (iss_buf_free_slot),
      .free_b_valid(iss_buf_wfree_valid),
      .free_b_idx  (iss_buf_wfree_slot),
      .count       (free_cnt)
  );

  // ---------------------------------------------------------------- per-slot state
  logic        [ LSLOTS-1:0][   CH_W-1:0] slot_chan_q;  // channel holding the slot
  wslot_meta_t [ LSLOTS-1:0]              meta_q;  // metadata, written at completion
  logic        [ LSLOTS-1:0]              null_q;  // bytes = 0
  logic        [ LSLOTS-1:0]              drop_q;
  logic        [ LSLOTS-1:0][WSLOT_W-1:0] next_q;  // successor in the channel's list

  logic                                   done_null;
  logic        [   CH_W-1:0]              done_chan;
  logic        [WSLOT_W-1:0]              done_slot;

  assign done_null = (wal_buf_done.meta.bytes == '0);
  assign done_chan = wal_buf_done.meta.chan;
  assign done_slot = wal_buf_done.slot;

  // ---------------------------------------------------------------- per-channel lists
  // One append (completion) and one removal (pop) per cycle and channel. When a list of
  // one slot loses it in the cycle a slot is appended, the appended slot becomes the head.
  logic [ NUM_CH-1:0][   WSLOT_W-1:0] head_q;
  logic [ NUM_CH-1:0][   WSLOT_W-1:0] tail_q;
  logic [ NUM_CH-1:0][WBUF_CNT_W-1:0] cnt_q;  // complete slots listed
  logic [ NUM_CH-1:0][WBUF_CNT_W-1:0] held_q;  // slots held, allocation to free
  logic [ NUM_CH-1:0]                 credit_q;
  logic [ NUM_CH-1:0]                 keep;  // the list keeps a slot this cycle
  logic [WSLOT_W-1:0]                 pop_slot;
  logic [WSLOT_W-1:0]                 pop_next;
  logic [   CH_W-1:0]                 free_a_chan;
  logic [   CH_W-1:0]                 free_b_chan;

  assign pop_slot    = head_q[iss_buf_pop_chan];
  assign pop_next    = next_q[sidx(pop_slot)];
  assign free_a_chan = slot_chan_q[sidx(iss_buf_free_slot)];
  assign free_b_chan = slot_chan_q[sidx(iss_buf_wfree_slot)];

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    logic                  add;
    logic                  rm;
    logic                  hold_add;
    logic                  hold_rm_a;
    logic                  hold_rm_b;
    logic [WBUF_CNT_W-1:0] cnt_d;
    logic [   WSLOT_W-1:0] head_d;
    logic [WBUF_CNT_W-1:0] held_d;

    always_comb begin
      add     = wal_buf_done_valid && (done_chan == CH_W'(c));
      rm      = iss_buf_pop && (iss_buf_pop_chan == CH_W'(c));
      keep[c] = (cnt_q[c] != '0) && !(rm && (cnt_q[c] == ONE));
    end

    always_comb begin
      cnt_d  = cnt_q[c] + WBUF_CNT_W'(add) - WBUF_CNT_W'(rm);
      head_d = head_q[c];
      if (rm) begin
        head_d = (cnt_q[c] == ONE) ? done_slot : pop_next;
      end else if (cnt_q[c] == '0) begin
        head_d = done_slot;
      end
    end

    // Slots held: allocation adds, the two frees remove.
    always_comb begin
      hold_add = wal_buf_alloc && (wal_buf_alloc_chan == CH_W'(c));
      hold_rm_a = iss_buf_free_valid && (free_a_chan == CH_W'(c));
      hold_rm_b = iss_buf_wfree_valid && (free_b_chan == CH_W'(c));
      held_d = held_q[c] + WBUF_CNT_W'(hold_add) - WBUF_CNT_W'(hold_rm_a) - WBUF_CNT_W'(hold_rm_b);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[c]   <= '0;
        tail_q[c]   <= '0;
        cnt_q[c]    <= '0;
        held_q[c]   <= '0;
        credit_q[c] <= 1'b0;
      end else begin
        head_q[c]   <= head_d;
        cnt_q[c]    <= cnt_d;
        held_q[c]   <= held_d;
        credit_q[c] <= (CMP_W'(held_d) < CMP_W'(regs_all_cfg[c].wr_credits));
        if (add) tail_q[c] <= done_slot;
      end
    end

    assign buf_iss_ready[c] = (cnt_q[c] != '0);
    assign buf_iss_null[c]  = null_q[sidx(head_q[c])];
    assign buf_iss_drop[c]  = drop_q[sidx(head_q[c])];
    assign buf_busy[c]      = (held_q[c] != '0);
  end

  assign buf_wal_credit = credit_q;

  // ---------------------------------------------------------------- per-slot updates
  logic               next_we;  // write the successor of the completing channel's tail
  logic [WSLOT_W-1:0] next_addr;

  assign next_we   = wal_buf_done_valid && keep[done_chan];
  assign next_addr = tail_q[done_chan];

  for (genvar s = 0; s < LSLOTS; s++) begin : g_slot
    logic alloc_s;
    logic done_s;

    assign alloc_s = wal_buf_alloc && (sidx(buf_wal_slot) == LS_W'(s));
    assign done_s  = wal_buf_done_valid && (sidx(done_slot) == LS_W'(s));

    // Datapath fields: written at allocation, completion or the append of a successor;
    // read only while the slot is held or listed.
    always_ff @(posedge clk) begin
      if (alloc_s) slot_chan_q[s] <= wal_buf_alloc_chan;
    end

    always_ff @(posedge clk) begin
      if (done_s) begin
        meta_q[s] <= wal_buf_done.meta;
        null_q[s] <= done_null;
        drop_q[s] <= wal_buf_done.meta.drop;
      end
    end

    always_ff @(posedge clk) begin
      if (next_we && (sidx(next_addr) == LS_W'(s))) next_q[s] <= done_slot;
    end
  end

  // ---------------------------------------------------------------- issue look-up
  assign buf_iss_head_slot = pop_slot;
  assign buf_iss_head_meta = meta_q[sidx(pop_slot)];

  // free_cnt is read by the checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic [FREE_CNT_W-1:0] unused_free_cnt;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_free_cnt = free_cnt;

endmodule
