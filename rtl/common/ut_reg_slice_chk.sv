// ut_reg_slice_chk: assertions of ut_reg_slice, bound to every instance.
// Output side: a beat offered is held (valid and data stable) until out_ready. Input
// side: in_ready falls only while the output register is held. Order and capacity: every
// output beat is the oldest accepted input beat not yet delivered (queue model kept from
// the handshakes), and at most two beats are inside the slice. Simulation only.
module ut_reg_slice_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    // input side
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    // output side
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  localparam int ENTRIES = 2;

  logic in_fire;
  logic out_fire;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // ---------------------------------------------------------------- reference model
  logic [WIDTH-1:0] model_q      [$];
  logic [WIDTH-1:0] model_head_q;
  int               model_size_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
      model_head_q <= '0;
      model_size_q <= 0;
    end else begin
      if (out_fire && model_q.size() > 0) void'(model_q.pop_front());
      if (in_fire) model_q.push_back(in_data);
      model_head_q <= (model_q.size() > 0) ? model_q[0] : '0;
      model_size_q <= model_q.size();
    end
  end

  // ---------------------------------------------------------------- output side
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("ut_reg_slice_chk: out_valid dropped before out_ready");

  a_out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ))
  else $error("ut_reg_slice_chk: out_data changed while held");

  // ---------------------------------------------------------------- input side
  a_in_ready_low_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |-> out_valid)
  else $error("ut_reg_slice_chk: in_ready low with an empty output register");

  // ---------------------------------------------------------------- order and capacity
  a_out_valid_model :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (model_size_q > 0))
  else $error("ut_reg_slice_chk: out_valid does not match the beats inside");

  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_data == model_head_q))
  else $error("ut_reg_slice_chk: output beat out of order");

  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) model_size_q <= ENTRIES)
  else $error("ut_reg_slice_chk: more than two beats inside");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid}))
  else $error("ut_reg_slice_chk: unknown handshake");

  // Full throughput: a beat taken at the output frees the input in the next cycle.
  a_in_ready_after_out_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_ready |=> in_ready)
  else $error("ut_reg_slice_chk: in_ready low in the cycle after out_ready");

endmodule

bind ut_reg_slice ut_reg_slice_chk #(
    .WIDTH(WIDTH)
) u_ut_reg_slice_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
