// ut_reg_slice_fv: formal wrapper of ut_reg_slice (proof harness; it also builds in Verilator).
// Input side and out_ready are free inputs. Proved, in every reachable state: an offered
// output beat holds (valid and data stable) until out_ready; in_ready is low only while the
// output register holds a beat, and is high in every cycle after one with out_ready high
// (full throughput); out_valid is high exactly when an accepted beat is inside;
// at most two beats are inside; and the order of a tracked beat: any one accepted beat,
// chosen by track_pick, stays inside until it leaves, is the output beat exactly when all
// beats accepted before it have left, and leaves with its own data. As any beat may be the
// tracked one, this covers every beat: no loss, no duplication, in order.
// Each property is one clocked expression, the form that the formal front end accepts.
// Assumption: the first cycle is a reset cycle; reset may come again at any time.
// With UT_FV_INDUCTION defined, invariants over the skid register are added (and proved)
// so that k-induction closes; the PDR proof runs without them.
module ut_reg_slice_fv #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    // slice inputs
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    // choice of the tracked beat: the accepted beat in a cycle with track_pick high
    input logic             track_pick
);

  localparam int CNT_W = 2;
  localparam logic [CNT_W-1:0] ENTRIES = CNT_W'(2);
  localparam logic [CNT_W-1:0] CNT_ONE = CNT_W'(1);

  // ---------------------------------------------------------------- design under proof
  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  ut_reg_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  logic in_fire;
  logic out_fire;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // ---------------------------------------------------------------- initial reset
  // Formal initial state only: the first cycle of every trace is a reset cycle.
  logic fv_first_q = 1'b1;

  always_ff @(posedge clk) begin
    fv_first_q <= 1'b0;
  end

  m_first_reset :
  assume property (@(posedge clk) !fv_first_q || !rst_n);

  // ---------------------------------------------------------------- reference count
  // Beats accepted and not yet delivered, from the handshakes alone.
  logic [CNT_W-1:0] ref_cnt_q;
  logic [CNT_W-1:0] ref_cnt_d;

  always_comb begin
    ref_cnt_d = ref_cnt_q;
    if (in_fire && !out_fire) begin
      ref_cnt_d = ref_cnt_q + CNT_ONE;
    end else if (out_fire && !in_fire) begin
      ref_cnt_d = ref_cnt_q - CNT_ONE;
    end
  end

  // ---------------------------------------------------------------- tracked beat
  // track_ahead_q counts the beats accepted before the tracked one and not yet delivered.
  logic             track_valid_q;
  logic [CNT_W-1:0] track_ahead_q;
  logic [WIDTH-1:0] track_data_q;
  logic             track_start;
  logic             track_valid_d;
  logic [CNT_W-1:0] track_ahead_d;

  assign track_start = in_fire && track_pick && !track_valid_q;

  always_comb begin
    track_valid_d = track_valid_q;
    track_ahead_d = track_ahead_q;
    if (track_start) begin
      track_valid_d = 1'b1;
      track_ahead_d = out_fire ? ref_cnt_q - CNT_ONE : ref_cnt_q;
    end else if (track_valid_q && out_fire) begin
      if (track_ahead_q == '0) begin
        track_valid_d = 1'b0;
      end else begin
        track_ahead_d = track_ahead_q - CNT_ONE;
      end
    end
  end

  // Previous-cycle output state for the hold properties.
  logic             held_q;  // out_valid and not out_ready in the previous cycle
  logic [WIDTH-1:0] held_data_q;
  logic             out_ready_q;  // out_ready in the previous cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_cnt_q     <= '0;
      track_valid_q <= 1'b0;
      track_ahead_q <= '0;
      held_q        <= 1'b0;
      out_ready_q   <= 1'b0;
    end else begin
      ref_cnt_q     <= ref_cnt_d;
      track_valid_q <= track_valid_d;
      track_ahead_q <= track_ahead_d;
      held_q        <= out_valid && !out_ready;
      out_ready_q   <= out_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) track_data_q <= in_data;
  end

  always_ff @(posedge clk) begin
    if (out_valid) held_data_q <= out_data;
  end

  // ---------------------------------------------------------------- output side
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) !held_q || out_valid);

  a_out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !held_q || (out_data == held_data_q));

  // ---------------------------------------------------------------- input side
  a_in_ready_low_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready || out_valid);

  a_in_ready_after_out_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !out_ready_q || in_ready);

  // ---------------------------------------------------------------- count and order
  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) ref_cnt_q <= ENTRIES);

  a_out_valid_ref :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (ref_cnt_q != '0));

  a_track_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    !track_valid_q || (track_ahead_q < ref_cnt_q));

  a_track_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(track_valid_q && (track_ahead_q == '0)) || (out_valid && (out_data == track_data_q)));

  // ---------------------------------------------------------------- induction invariants
`ifdef UT_FV_INDUCTION
  i_skid_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_dut.skid_valid_q == (ref_cnt_q == ENTRIES));

  i_track_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(track_valid_q && (track_ahead_q == CNT_ONE)) || (u_dut.skid_data_q == track_data_q));
`endif

  // ---------------------------------------------------------------- reachability
  c_full_stream :
  cover property (@(posedge clk) disable iff (!rst_n) (ref_cnt_q == ENTRIES) && out_fire);

  c_track_second :
  cover property (@(posedge clk) disable iff (!rst_n)
    track_valid_q && (track_ahead_q == CNT_ONE) && out_fire);

endmodule
