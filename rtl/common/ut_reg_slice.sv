// ut_reg_slice: full-throughput register slice (skid buffer).
// Latency 1 cycle. out_valid, out_data and in_ready all come from flops, so the slice
// cuts the forward and the backward timing path. One transfer per cycle sustained.
// Two entries: the output register and a skid register. in_ready is high while the skid
// register is empty; a beat that arrives while the output register is held (out_valid
// and not out_ready) goes to the skid register, which refills the output register first.
// Handshakes: valid/ready on both sides; out_valid and out_data hold until out_ready.
module ut_reg_slice #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    // input side
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    // output side
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  // ---------------------------------------------------------------- parameter checks
  if (WIDTH < 1) begin : g_chk_width
    $fatal(1, "ut_reg_slice: WIDTH must be at least 1");
  end

  // ---------------------------------------------------------------- state
  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;

  logic             in_fire;
  logic             out_load;  // output register empty or emptied in this cycle
  logic             out_valid_d;
  logic             out_data_en;
  logic             skid_valid_d;
  logic             skid_data_en;

  assign in_ready = !skid_valid_q;
  assign in_fire  = in_valid && !skid_valid_q;
  assign out_load = !out_valid_q || out_ready;

  // ---------------------------------------------------------------- output register
  // Refilled from the skid register when it holds a beat, otherwise from the input.
  always_comb begin
    out_valid_d = out_valid_q;
    out_data_en = 1'b0;
    if (out_load) begin
      out_valid_d = skid_valid_q || in_valid;
      out_data_en = skid_valid_q || in_valid;
    end
  end

  // ---------------------------------------------------------------- skid register
  // Takes an accepted beat while the output register is held; empties on a refill.
  always_comb begin
    skid_valid_d = skid_valid_q;
    skid_data_en = 1'b0;
    if (out_load) begin
      skid_valid_d = 1'b0;
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
      skid_data_en = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (out_data_en) out_data_q <= skid_valid_q ? skid_data_q : in_data;
  end

  always_ff @(posedge clk) begin
    if (skid_data_en) skid_data_q <= in_data;
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
