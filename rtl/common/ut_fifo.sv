// ut_fifo: synchronous flop FIFO.
// Latency: a written entry is readable the next cycle (no fall-through). Full throughput:
// one write and one read per cycle, also when full if a read happens in the same cycle
// (wr_ready = not full or rd_ready: the only combinational path through the cell).
// Handshakes: wr_valid/wr_ready and rd_valid/rd_ready; a write or read takes place when
// valid and ready are both high. rd_valid and rd_data are functions of flops only.
// flush empties the FIFO next cycle; a write in the flush cycle is discarded.
// Storage: circular buffer of DEPTH separate registers (never an inferred memory) with
// read and write pointers and an occupancy count; DEPTH is any value of at least 1.
module ut_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,     // synchronous clear
    // write side
    input  logic               wr_valid,
    output logic               wr_ready,  // not full, or full with a read in this cycle
    input  logic [  WIDTH-1:0] wr_data,
    // read side
    output logic               rd_valid,  // not empty
    input  logic               rd_ready,
    output logic [  WIDTH-1:0] rd_data,   // head entry, from flops
    // status
    output logic [LEVEL_W-1:0] level
);

  // ---------------------------------------------------------------- parameter checks
  if (WIDTH < 1) begin : g_chk_width
    $fatal(1, "ut_fifo: WIDTH must be at least 1");
  end
  if (DEPTH < 1) begin : g_chk_depth
    $fatal(1, "ut_fifo: DEPTH must be at least 1");
  end

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(DEPTH);

  // ---------------------------------------------------------------- state
  logic [  PTR_W-1:0]            wr_ptr_q;
  logic [  PTR_W-1:0]            rd_ptr_q;
  logic [LEVEL_W-1:0]            count_q;
  logic [  DEPTH-1:0][WIDTH-1:0] entry_q;

  logic                          full;
  logic                          empty;
  logic                          wr_en;
  logic                          rd_en;
  logic [  PTR_W-1:0]            wr_ptr_d;
  logic [  PTR_W-1:0]            rd_ptr_d;
  logic [LEVEL_W-1:0]            count_d;

  // ---------------------------------------------------------------- handshakes
  assign full     = (count_q == LEVEL_FULL);
  assign empty    = (count_q == '0);
  assign wr_ready = !full || rd_ready;
  assign rd_valid = !empty;
  assign wr_en    = wr_valid && wr_ready;
  assign rd_en    = rd_valid && rd_ready;

  // ---------------------------------------------------------------- next pointers
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (flush) begin
      wr_ptr_d = '0;
    end else if (wr_en) begin
      wr_ptr_d = (wr_ptr_q == PTR_LAST) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_comb begin
    rd_ptr_d = rd_ptr_q;
    if (flush) begin
      rd_ptr_d = '0;
    end else if (rd_en) begin
      rd_ptr_d = (rd_ptr_q == PTR_LAST) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------- next count
  always_comb begin
    count_d = count_q;
    if (flush) begin
      count_d = '0;
    end else if (wr_en && !rd_en) begin
      count_d = count_q + 1'b1;
    end else if (rd_en && !wr_en) begin
      count_d = count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------- control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // ---------------------------------------------------------------- storage
  // One register per entry, loaded when it is the write target.
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic entry_en;
    assign entry_en = wr_en && (wr_ptr_q == PTR_W'(e));
    always_ff @(posedge clk) begin
      if (entry_en) entry_q[e] <= wr_data;
    end
  end

  assign rd_data = entry_q[rd_ptr_q];
  assign level   = count_q;

endmodule
