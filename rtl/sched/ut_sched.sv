// ut_sched: channel scheduler: one registered grant per cycle among eligible channels.
// Latency class first (round-robin), then priority levels 3 to 0, weighted round-robin
// inside a level (ut_sched_wrr). Eligible: a burst to issue, not in the grant register
// nor in the sequencer's stage 1, read credit, read-engine room and a landing slot under
// the reservation rules, counting the grants still in flight (the grant register and the
// previous grant, which the sequencer's stage 1 holds). Resource terms come from registered
// inputs and own flops only; seq_sched_pending passes an AND, the arbiters and the level
// select into the grant register. Latency: pending in cycle X, grant visible in X+1.
module ut_sched
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Only prio, weight, lat_class and rd_credits of the configuration are read.
    // verilator lint_off UNUSEDSIGNAL
    input  chan_cfg_t    [  NUM_CH-1:0]               regs_all_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // sequencer
    input  logic         [  NUM_CH-1:0]               seq_sched_pending,
    input  logic         [  NUM_CH-1:0]               seq_sched_busy,
    output grant_t                                    sched_seq_grant,
    // landing buffer and read engine
    input  slot_status_t                              lbuf_sched_slots,
    input  logic         [  NUM_CH-1:0]               lbuf_sched_head,
    input  logic         [  NUM_CH-1:0][CREDIT_W-1:0] lbuf_sched_held,
    input  logic         [CREDIT_W-1:0]               rd_sched_room
);

  // ---------------------------------------------------------------- constants
  localparam int PRIO_W = $bits(regs_all_cfg[0].prio);
  localparam int NUM_PRIO = 1 << PRIO_W;
  localparam int WEIGHT_W = $bits(regs_all_cfg[0].weight);
  localparam int FLIGHT_W = 2;  // 0..2 grants in flight
  localparam int SLOTCNT_W = SLOT_W + 1;  // width of the free-slot counts
  localparam int CMP_W = ((SLOTCNT_W > CREDIT_W) ? SLOTCNT_W : CREDIT_W) + 2;

  // ---------------------------------------------------------------- grant registers
  grant_t grant_d;
  grant_t grant_q;  // grant register (sequencer stage 1 reads it in cycle G)
  grant_t grant_s1_q;  // previous grant: in the sequencer's stage 1 (allocating)

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q    <= '0;
      grant_s1_q <= '0;
    end else begin
      grant_q    <= grant_d;
      grant_s1_q <= grant_q;
    end
  end

  assign sched_seq_grant = grant_q;

  // ---------------------------------------------------------------- grants in flight
  // The registered inputs count every allocation up to the previous cycle; the grant in
  // the grant register and the one in the sequencer's stage 1 are not in them yet.
  logic [  NUM_CH-1:0] in_grant;  // channel c is in the grant register
  logic [  NUM_CH-1:0] in_s1;  // channel c is the previous grant
  logic [FLIGHT_W-1:0] n_flight;  // grants in flight, all channels

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      in_grant[c] = grant_q.valid && (grant_q.chan == CH_W'(c));
      in_s1[c]    = grant_s1_q.valid && (grant_s1_q.chan == CH_W'(c));
    end
    n_flight = FLIGHT_W'(grant_q.valid) + FLIGHT_W'(grant_s1_q.valid);
  end

  // ---------------------------------------------------------------- resources
  // Every grant in flight is subtracted from free_bulk as well: a latency-class burst that
  // finds its reserve used takes a bulk slot, so counting only bulk grants could promise
  // one slot twice.
  logic              room_ok;  // read-engine room left after the grants in flight
  logic              lat_slot_ok;  // a free latency-reserve slot
  logic              bulk_slot_ok;  // a bulk slot outside the head reserve
  logic              head_slot_ok;  // a bulk slot for the head packet
  logic [NUM_CH-1:0] credit_ok;
  logic [NUM_CH-1:0] slot_ok;
  logic [NUM_CH-1:0] res_ok;  // all resource terms of channel c

  always_comb begin
    room_ok      = (CMP_W'(rd_sched_room) > CMP_W'(n_flight));
    lat_slot_ok  = (CMP_W'(lbuf_sched_slots.free_lat) > CMP_W'(n_flight));
    bulk_slot_ok = (CMP_W'(lbuf_sched_slots.free_bulk) > CMP_W'(n_flight) + CMP_W'(HEAD_RESERVE));
    head_slot_ok = (CMP_W'(lbuf_sched_slots.free_bulk) > CMP_W'(n_flight));
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      credit_ok[c] = (CMP_W'(lbuf_sched_held[c]) + CMP_W'(in_grant[c]) + CMP_W'(in_s1[c])
                      < CMP_W'(regs_all_cfg[c].rd_credits));
      if (regs_all_cfg[c].lat_class) begin
        // A latency-class burst takes a free reserve slot, or a bulk slot outside the head
        // reserve: never the last bulk slots, which the bulk head packet needs to finish
        // before the packer turns to the latency order.
        slot_ok[c] = lat_slot_ok || bulk_slot_ok;
      end else if (lbuf_sched_head[c]) begin
        slot_ok[c] = head_slot_ok;
      end else begin
        slot_ok[c] = bulk_slot_ok;
      end
      res_ok[c] = credit_ok[c] && slot_ok[c] && room_ok;
    end
  end

  // ---------------------------------------------------------------- eligibility
  logic [NUM_CH-1:0] ready;  // work and resources
  logic [NUM_CH-1:0] elig;  // ready and not in the sequencer pipeline

  always_comb begin
    ready = seq_sched_pending & res_ok;
    elig  = ready & ~in_grant & ~seq_sched_busy;
  end

  // ---------------------------------------------------------------- latency class
  logic [NUM_CH-1:0] lat_member;
  logic              lat_valid;
  logic [NUM_CH-1:0] lat_grant;
  logic [  CH_W-1:0] lat_idx;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      lat_member[c] = regs_all_cfg[c].lat_class;
    end
  end

  ut_rr_arb #(
      .N(NUM_CH)
  ) u_lat_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (elig & lat_member),
      .advance    (lat_valid),
      .grant_valid(lat_valid),
      .grant      (lat_grant),
      .grant_idx  (lat_idx)
  );

  // ---------------------------------------------------------------- priority levels
  logic [  NUM_CH-1:0][WEIGHT_W-1:0] cfg_weight;
  logic [NUM_PRIO-1:0][  NUM_CH-1:0] lvl_member;
  logic [NUM_PRIO-1:0]               lvl_take;
  logic [NUM_PRIO-1:0]               lvl_valid;
  logic [NUM_PRIO-1:0][  NUM_CH-1:0] lvl_cand;
  logic [NUM_PRIO-1:0][    CH_W-1:0] lvl_idx;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      cfg_weight[c] = regs_all_cfg[c].weight;
      for (int l = 0; l < NUM_PRIO; l++) begin
        lvl_member[l][c] = !regs_all_cfg[c].lat_class && (regs_all_cfg[c].prio == PRIO_W'(l));
      end
    end
  end

  for (genvar l = 0; l < NUM_PRIO; l++) begin : g_lvl
    ut_sched_wrr #(
        .N       (NUM_CH),
        .WEIGHT_W(WEIGHT_W)
    ) u_wrr (
        .clk       (clk),
        .rst_n     (rst_n),
        .req       (elig & lvl_member[l]),
        .ready     (ready & lvl_member[l]),
        .weight    (cfg_weight),
        .take      (lvl_take[l]),
        .cand_valid(lvl_valid[l]),
        .cand      (lvl_cand[l]),
        .cand_idx  (lvl_idx[l])
    );
  end

  // ---------------------------------------------------------------- level select
  logic [NUM_CH-1:0] win_1h;  // granted channel, one-hot or zero

  always_comb begin
    grant_d  = '0;
    win_1h   = '0;
    lvl_take = '0;
    if (lat_valid) begin
      grant_d.valid = 1'b1;
      grant_d.chan  = lat_idx;
      win_1h        = lat_grant;
    end else begin
      for (int l = NUM_PRIO - 1; l >= 0; l--) begin
        if (lvl_valid[l] && !grant_d.valid) begin
          grant_d.valid = 1'b1;
          grant_d.chan  = lvl_idx[l];
          win_1h        = lvl_cand[l];
          lvl_take[l]   = 1'b1;
        end
      end
    end
  end

endmodule
