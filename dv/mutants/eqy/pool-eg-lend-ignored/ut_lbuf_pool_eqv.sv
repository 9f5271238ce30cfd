// ut_lbuf_pool_eqv: equivalence miter of the mutant pool-eg-lend-ignored (proof harness,
// bound into every ut_lbuf_pool of the landing-slot pool proof). It drives
// ut_lbuf_pool_mut, the copy of ut_lbuf_pool with the mutant's one-line fault that the
// proof's runner writes from dv/mutants/mutants.list, with the inputs of the product's pool,
// which stays in the loop with the product's scheduler; the copy's outputs go nowhere else.
// Asserted in every cycle out of reset: the copy charges every allocation to the same pool,
// holds the same counts and shows the scheduler the same status. The charge outside an
// allocation is not compared: the landing buffer stores a charge only with an allocation.
module ut_lbuf_pool_eqv
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 alloc_valid,
    input logic         [   CH_W-1:0]           alloc_chan,
    input logic                                 alloc_lat,
    input logic                                 alloc_copy,
    input pool_e                                alloc_pool,
    input logic         [ NUM_CH-1:0]           mark_bulk,
    input logic         [ NUM_CH-1:0]           mark_lat,
    input logic         [        2:0]           free_valid,
    input pool_e        [        2:0]           free_pool,
    input logic         [   SLOT_W:0]           room_eg,
    input logic         [   SLOT_W:0]           room_cp,
    input slot_status_t                         sched_slots,
    input logic         [CHARGES-1:0][SLOT_W:0] held
);

  pool_e                                mut_alloc_pool;
  slot_status_t                         mut_sched_slots;
  logic         [CHARGES-1:0][SLOT_W:0] mut_held;

  ut_lbuf_pool_mut u_mut (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_chan (alloc_chan),
      .alloc_lat  (alloc_lat),
      .alloc_copy (alloc_copy),
      .alloc_pool (mut_alloc_pool),
      .mark_bulk  (mark_bulk),
      .mark_lat   (mark_lat),
      .free_valid (free_valid),
      .free_pool  (free_pool),
      .room_eg    (room_eg),
      .room_cp    (room_cp),
      .sched_slots(mut_sched_slots),
      .held       (mut_held)
  );

  a_eqv_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
    !alloc_valid || (mut_alloc_pool == alloc_pool));

  a_eqv_held :
  assert property (@(posedge clk) disable iff (!rst_n) mut_held == held);

  a_eqv_status :
  assert property (@(posedge clk) disable iff (!rst_n) mut_sched_slots == sched_slots);

endmodule

bind ut_lbuf_pool ut_lbuf_pool_eqv u_eqv (.*);
