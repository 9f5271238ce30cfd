// ut_fifo_fv: formal wrapper of ut_fifo (proof harness; it also builds in Verilator).
// Every FIFO input is a free input of the wrapper. Proved, in every reachable state:
// no overflow (a write into a full FIFO only with a read in the same cycle), no underflow
// (no read while empty), the handshakes match the level, the level stays within 0..DEPTH
// and equals the writes minus the reads since the last reset or flush, and the data order
// of a tracked entry: any one write, chosen by track_pick, stays inside the FIFO until it
// is read, is the head exactly when all entries written before it have been read, and is
// then read with its own data. As any write may be the tracked one, this covers every
// entry: no loss, no duplication, first in first out.
// Each property is one clocked expression, the form that the formal front end accepts.
// Assumptions: the first cycle is a reset cycle; reset and flush may come at any time.
// With UT_FV_INDUCTION defined, invariants over the FIFO's pointers and entries are added
// (and proved) so that k-induction closes; the PDR proof runs without them.
module ut_fifo_fv #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    // FIFO inputs
    input logic             flush,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_ready,
    // choice of the tracked entry: the write in a cycle with track_pick high
    input logic             track_pick
);

  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(DEPTH);
  localparam logic [LEVEL_W-1:0] LEVEL_ONE = LEVEL_W'(1);

  // ---------------------------------------------------------------- design under proof
  logic               wr_ready;
  logic               rd_valid;
  logic [  WIDTH-1:0] rd_data;
  logic [LEVEL_W-1:0] level;

  ut_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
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

  logic wr_fire;
  logic rd_fire;

  assign wr_fire = wr_valid && wr_ready;
  assign rd_fire = rd_valid && rd_ready;

  // ---------------------------------------------------------------- initial reset
  // Formal initial state only: the first cycle of every trace is a reset cycle.
  logic fv_first_q = 1'b1;

  always_ff @(posedge clk) begin
    fv_first_q <= 1'b0;
  end

  m_first_reset :
  assume property (@(posedge clk) !fv_first_q || !rst_n);

  // ---------------------------------------------------------------- reference level
  // Writes minus reads since the last reset or flush, from the handshakes alone.
  logic [LEVEL_W-1:0] ref_level_q;
  logic [LEVEL_W-1:0] ref_level_d;

  always_comb begin
    ref_level_d = ref_level_q;
    if (flush) begin
      ref_level_d = '0;
    end else if (wr_fire && !rd_fire) begin
      ref_level_d = ref_level_q + LEVEL_ONE;
    end else if (rd_fire && !wr_fire) begin
      ref_level_d = ref_level_q - LEVEL_ONE;
    end
  end

  // ---------------------------------------------------------------- tracked entry
  // track_ahead_q counts the entries written before the tracked one and not yet read.
  logic               track_valid_q;
  logic [LEVEL_W-1:0] track_ahead_q;
  logic [  WIDTH-1:0] track_data_q;
  logic               track_start;
  logic               track_valid_d;
  logic [LEVEL_W-1:0] track_ahead_d;

  assign track_start = wr_fire && track_pick && !track_valid_q && !flush;

  always_comb begin
    track_valid_d = track_valid_q;
    track_ahead_d = track_ahead_q;
    if (flush) begin
      track_valid_d = 1'b0;
    end else if (track_start) begin
      track_valid_d = 1'b1;
      track_ahead_d = rd_fire ? ref_level_q - LEVEL_ONE : ref_level_q;
    end else if (track_valid_q && rd_fire) begin
      if (track_ahead_q == '0) begin
        track_valid_d = 1'b0;
      end else begin
        track_ahead_d = track_ahead_q - LEVEL_ONE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_level_q   <= '0;
      track_valid_q <= 1'b0;
      track_ahead_q <= '0;
    end else begin
      ref_level_q   <= ref_level_d;
      track_valid_q <= track_valid_d;
      track_ahead_q <= track_ahead_d;
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) track_data_q <= wr_data;
  end

  // ---------------------------------------------------------------- write side
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(wr_fire && (level == LEVEL_FULL) && !rd_fire));

  a_wr_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_ready == ((level != LEVEL_FULL) || rd_ready));

  // ---------------------------------------------------------------- read side
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_fire && (level == '0)));

  a_rd_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == (level != '0));

  // ---------------------------------------------------------------- level
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_FULL);

  a_level_ref :
  assert property (@(posedge clk) disable iff (!rst_n) level == ref_level_q);

  // ---------------------------------------------------------------- data order
  a_track_inside :
  assert property (@(posedge clk) disable iff (!rst_n) !track_valid_q || (track_ahead_q < level));

  a_track_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(track_valid_q && (track_ahead_q == '0)) || (rd_valid && (rd_data == track_data_q)));

  // ---------------------------------------------------------------- induction invariants
`ifdef UT_FV_INDUCTION
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int SUM_W = PTR_W + 1;
  localparam logic [SUM_W-1:0] SUM_DEPTH = SUM_W'(DEPTH);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  // Position that lies ofs entries after the read pointer, on the ring of DEPTH entries.
  function automatic logic [PTR_W-1:0] ring_pos(input logic [PTR_W-1:0] base,
                                                input logic [LEVEL_W-1:0] ofs);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(base) + SUM_W'(ofs);
    return (sum >= SUM_DEPTH) ? PTR_W'(sum - SUM_DEPTH) : PTR_W'(sum);
  endfunction

  i_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (u_dut.wr_ptr_q <= PTR_LAST) && (u_dut.rd_ptr_q <= PTR_LAST));

  i_ptr_count :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.wr_ptr_q == ring_pos(
      u_dut.rd_ptr_q, u_dut.count_q
  ));

  i_track_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !track_valid_q || (u_dut.entry_q[ring_pos(
      u_dut.rd_ptr_q, track_ahead_q
  )] == track_data_q));
`endif

  // ---------------------------------------------------------------- reachability
  c_full_rd_wr :
  cover property (@(posedge clk) disable iff (!rst_n) (level == LEVEL_FULL) && wr_fire && rd_fire);

  c_track_enter_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    track_start && (level == LEVEL_FULL) && rd_fire);

  c_track_leave_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    track_valid_q && rd_fire && (track_ahead_q == '0) && (level == LEVEL_FULL));

endmodule
