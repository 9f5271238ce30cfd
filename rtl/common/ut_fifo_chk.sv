// ut_fifo_chk: assertions of ut_fifo, bound to every instance.
// Checks the write side (a write into a full FIFO only together with a read), the read
// side (no read from an empty FIFO), the level (range, consistency with rd_valid and
// wr_ready, and against a count of the handshakes) and the data order against a queue
// model that the checker keeps from the handshakes. Simulation only.
module ut_fifo_chk #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    // write side
    input logic               wr_valid,
    input logic               wr_ready,
    input logic [  WIDTH-1:0] wr_data,
    // read side
    input logic               rd_valid,
    input logic               rd_ready,
    input logic [  WIDTH-1:0] rd_data,
    // status
    input logic [LEVEL_W-1:0] level
);

  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(DEPTH);

  logic wr_fire;
  logic rd_fire;

  assign wr_fire = wr_valid && wr_ready;
  assign rd_fire = rd_valid && rd_ready;

  // ---------------------------------------------------------------- reference model
  // Entries written and not yet read, in order; size and head as registers for the
  // properties (the queue itself is only used in this procedural block).
  logic [WIDTH-1:0] model_q      [$];
  logic [WIDTH-1:0] model_head_q;
  int               model_size_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
      model_head_q <= '0;
      model_size_q <= 0;
    end else begin
      if (flush) begin
        model_q.delete();
      end else begin
        if (rd_fire && model_q.size() > 0) void'(model_q.pop_front());
        if (wr_fire) model_q.push_back(wr_data);
      end
      model_head_q <= (model_q.size() > 0) ? model_q[0] : '0;
      model_size_q <= model_q.size();
    end
  end

  // ---------------------------------------------------------------- write side
  // No write into a full FIFO, except together with a read.
  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire && (level == LEVEL_FULL) |-> rd_fire)
  else $error("ut_fifo_chk: write into a full FIFO without a read");

  a_wr_ready :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    wr_ready == ((level != LEVEL_FULL) || rd_ready)
  )
  else $error("ut_fifo_chk: wr_ready does not match the level");

  // ---------------------------------------------------------------- read side
  a_no_read_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> (level != '0))
  else $error("ut_fifo_chk: read from an empty FIFO");

  a_rd_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == (level != '0))
  else $error("ut_fifo_chk: rd_valid does not match the level");

  // ---------------------------------------------------------------- level
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= DEPTH)
  else $error("ut_fifo_chk: level above DEPTH");

  a_level_model :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) == model_size_q)
  else $error("ut_fifo_chk: level %0d, entries written and not read %0d", level, model_size_q);

  // ---------------------------------------------------------------- data order
  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> (rd_data == model_head_q))
  else $error("ut_fifo_chk: read data out of order");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_ready, rd_valid, level}))
  else $error("ut_fifo_chk: unknown handshake or level");

endmodule

bind ut_fifo ut_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ut_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .level   (level)
);
