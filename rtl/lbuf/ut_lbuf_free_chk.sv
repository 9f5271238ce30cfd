// ut_lbuf_free_chk: assertions of the landing-buffer free list (ut_lbuf_free), bound
// below. Allocation only with a free slot; occupancy never above LBUF_SLOTS; no double
// free: a shadow set of free slots kept here must hold every allocated head and none of
// the freed slots, the three frees of a cycle name different slots, and the count
// matches the shadow set.
module ut_lbuf_free_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  alloc,
    input logic [    SLOT_W-1:0] head,
    input logic                  free_a_valid,
    input logic [    SLOT_W-1:0] free_a_slot,
    input logic                  free_b_valid,
    input logic [    SLOT_W-1:0] free_b_slot,
    input logic                  free_c_valid,
    input logic [    SLOT_W-1:0] free_c_slot,
    input logic [FREE_CNT_W-1:0] count
);

  logic [LBUF_SLOTS-1:0] is_free_q;  // shadow set of free slots

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_free_q <= '1;
    end else begin
      if (alloc) is_free_q[head] <= 1'b0;
      if (free_a_valid) is_free_q[free_a_slot] <= 1'b1;
      if (free_b_valid) is_free_q[free_b_slot] <= 1'b1;
      if (free_c_valid) is_free_q[free_c_slot] <= 1'b1;
    end
  end

  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> ((count != '0) && is_free_q[head]))
  else $error("ut_lbuf_free: allocation without a free slot");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= LBUF_SLOTS)
  else $error("ut_lbuf_free: free-list occupancy above LBUF_SLOTS");

  a_no_double_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) free_a_valid |-> !is_free_q[free_a_slot])
  else $error("ut_lbuf_free: egress pop frees a slot that is already free");

  a_no_double_free_b :
  assert property (@(posedge clk) disable iff (!rst_n) free_b_valid |-> !is_free_q[free_b_slot])
  else $error("ut_lbuf_free: copy pop frees a slot that is already free");

  a_no_double_free_c :
  assert property (@(posedge clk) disable iff (!rst_n) free_c_valid |-> !is_free_q[free_c_slot])
  else $error("ut_lbuf_free: drain frees a slot that is already free");

  a_frees_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(free_a_valid && free_b_valid && (free_a_slot == free_b_slot)) &&
    !(free_a_valid && free_c_valid && (free_a_slot == free_c_slot)) &&
    !(free_b_valid && free_c_valid && (free_b_slot == free_c_slot)))
  else $error("ut_lbuf_free: one slot freed twice in a cycle");

  a_count_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == $countones(is_free_q))
  else $error("ut_lbuf_free: count differs from the free slots");

endmodule

bind ut_lbuf_free ut_lbuf_free_chk u_lbuf_free_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc       (alloc),
    .head        (head),
    .free_a_valid(free_a_valid),
    .free_a_slot (free_a_slot),
    .free_b_valid(free_b_valid),
    .free_b_slot (free_b_slot),
    .free_c_valid(free_c_valid),
    .free_c_slot (free_c_slot),
    .count       (count)
);
