// ut_ram_1r1w: one-read one-write synchronous RAM wrapper.
// Latency: rd_data is valid the cycle after rd_en. A read of the address written in the
// same cycle returns the old data. Arrays over 4,096 bits map to the asap7 fakeregfile
// macros in synthesis; smaller ones and simulation use the behavioral model below.
// rd_data holds until the next rd_en. No write mask (the macro mask is tied to all ones).
// Macro choice by depth (tiled in width, and in depth where DEPTH exceeds the macro):
// up to 32 words fakeregfile_32x46, up to 64 fakeregfile_64x64, deeper
// fakeregfile_128x64. Unused data bits are written zero and not read. Around the macros
// a hold register keeps rd_data stable after the read cycle. No reset: the contents and
// rd_data are undefined until written and read.
module ut_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    // write port
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    // read port
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // ---------------------------------------------------------------- parameter checks
  if (WIDTH < 1 || DEPTH < 1) begin : g_chk_size
    $fatal(1, "ut_ram_1r1w: WIDTH and DEPTH must be at least 1");
  end

`ifdef SYNTHESIS
  // Largest array kept in flops (the synthesis flow's inferred-memory limit).
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
  // Simulation always uses the behavioral model.
  localparam bit USE_MACRO = 1'b0;
`endif

`ifdef SYNTHESIS
  if (USE_MACRO) begin : g_macro
    // ---------------------------------------------------------------- macro tiling
    typedef enum int {
      M_32X46,
      M_64X64,
      M_128X64
    } macro_e;

    localparam macro_e MACRO = (DEPTH <= 32) ? M_32X46 : (DEPTH <= 64) ? M_64X64 : M_128X64;
    localparam int M_DEPTH = (MACRO == M_32X46) ? 32 : (MACRO == M_64X64) ? 64 : 128;
    localparam int M_WIDTH = (MACRO == M_32X46) ? 46 : 64;
    localparam int M_ADDR_W = $clog2(M_DEPTH);
    localparam int ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * M_WIDTH;
    localparam int EXT_W = (ROWS > 1) ? M_ADDR_W + ROW_W : M_ADDR_W;

    logic [   EXT_W-1:0]            wr_addr_ext;
    logic [   EXT_W-1:0]            rd_addr_ext;
    logic [M_ADDR_W-1:0]            macro_wr_addr;
    logic [M_ADDR_W-1:0]            macro_rd_addr;
    logic [   ROW_W-1:0]            wr_row;
    logic [   ROW_W-1:0]            rd_row;
    logic [   ROW_W-1:0]            rd_row_q;
    logic [   PAD_W-1:0]            wr_data_pad;
    // The pad bits of the last macro column are written zero and never read.
    // verilator lint_off UNUSEDSIGNAL
    logic [    ROWS-1:0][PAD_W-1:0] row_rd_data;
    // verilator lint_on UNUSEDSIGNAL
    logic [   WIDTH-1:0]            macro_rd_data;
    logic                           rd_q;  // the previous cycle was a read
    logic [   WIDTH-1:0]            hold_q;

    // Address split: low bits address a macro word, high bits select a row of macros.
    assign wr_addr_ext   = EXT_W'(wr_addr);
    assign rd_addr_ext   = EXT_W'(rd_addr);
    assign macro_wr_addr = wr_addr_ext[M_ADDR_W-1:0];
    assign macro_rd_addr = rd_addr_ext[M_ADDR_W-1:0];
    if (ROWS > 1) begin : g_rows
      assign wr_row = wr_addr_ext[M_ADDR_W+:ROW_W];
      assign rd_row = rd_addr_ext[M_ADDR_W+:ROW_W];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end
    assign wr_data_pad = PAD_W'(wr_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_wen;
      logic row_ren;
      assign row_wen = wr_en && (wr_row == ROW_W'(r));
      assign row_ren = rd_en && (rd_row == ROW_W'(r));
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == M_32X46) begin : g_m
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_pad[c*M_WIDTH+:M_WIDTH]),
              .wmask_in ({M_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[r][c*M_WIDTH+:M_WIDTH])
          );
        end else if (MACRO == M_64X64) begin : g_m
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_pad[c*M_WIDTH+:M_WIDTH]),
              .wmask_in ({M_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[r][c*M_WIDTH+:M_WIDTH])
          );
        end else begin : g_m
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_pad[c*M_WIDTH+:M_WIDTH]),
              .wmask_in ({M_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[r][c*M_WIDTH+:M_WIDTH])
          );
        end
      end
    end

    // ---------------------------------------------------------------- read data
    // rd_q and rd_row_q only qualify rd_data, which is undefined before the first read,
    // so they need no reset.
    always_ff @(posedge clk) begin
      rd_q <= rd_en;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_row_q <= rd_row;
    end

    assign macro_rd_data = row_rd_data[rd_row_q][WIDTH-1:0];

    always_ff @(posedge clk) begin
      if (rd_q) hold_q <= macro_rd_data;
    end

    assign rd_data = rd_q ? macro_rd_data : hold_q;
  end
`endif

  if (!USE_MACRO) begin : g_flops
    // ---------------------------------------------------------------- behavioral model
    // The read samples the array before the write of the same edge: old data.
    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) mem_q[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data_q <= mem_q[rd_addr];
    end

    assign rd_data = rd_data_q;
  end

endmodule
