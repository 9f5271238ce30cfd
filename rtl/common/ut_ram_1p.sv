// ut_ram_1p: one-port synchronous RAM wrapper (read or write in a cycle).
// Latency: rdata is valid the cycle after a read (en & ~we); it holds until the next read.
// Arrays over 4,096 bits map to the asap7 fakeram macros in synthesis; smaller ones and
// simulation use the behavioral model below. No write mask.
// Macro choice by depth (tiled in width, and in depth where DEPTH exceeds the macro):
// up to 64 words fakeram7_64x256, up to 128 fakeram7_128x64, up to 256 fakeram7_256x256,
// deeper fakeram7_2048x39. Unused data bits are written zero and not read. Around the
// macros a hold register keeps rdata stable after the read cycle, as the macro output
// is not defined in cycles without a read. No reset: the contents and rdata are undefined
// until written and read.
module ut_ram_1p #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,     // access in this cycle
    input  logic              we,     // write (with en); read when low
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------- parameter checks
  if (WIDTH < 1 || DEPTH < 1) begin : g_chk_size
    $fatal(1, "ut_ram_1p: WIDTH and DEPTH must be at least 1");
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
      M_64X256,
      M_128X64,
      M_256X256,
      M_2048X39
    } macro_e;

    localparam macro_e MACRO = (DEPTH <= 64)  ? M_64X256  :
                               (DEPTH <= 128) ? M_128X64  :
                               (DEPTH <= 256) ? M_256X256 : M_2048X39;
    localparam int M_DEPTH   = (MACRO == M_64X256)  ? 64  :
                               (MACRO == M_128X64)  ? 128 :
                               (MACRO == M_256X256) ? 256 : 2048;
    localparam int M_WIDTH   = (MACRO == M_64X256)  ? 256 :
                               (MACRO == M_128X64)  ? 64  :
                               (MACRO == M_256X256) ? 256 : 39;
    localparam int M_ADDR_W = $clog2(M_DEPTH);
    localparam int ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * M_WIDTH;
    localparam int EXT_W = (ROWS > 1) ? M_ADDR_W + ROW_W : M_ADDR_W;

    logic [M_ADDR_W-1:0]            macro_addr;
    logic [   ROW_W-1:0]            row_sel;
    logic [   ROW_W-1:0]            row_sel_q;
    logic [   PAD_W-1:0]            wdata_pad;
    // The pad bits of the last macro column are written zero and never read.
    // verilator lint_off UNUSEDSIGNAL
    logic [    ROWS-1:0][PAD_W-1:0] row_rdata;
    // verilator lint_on UNUSEDSIGNAL
    logic [   WIDTH-1:0]            macro_rdata;
    logic                           rd_q;  // the previous cycle was a read
    logic [   WIDTH-1:0]            hold_q;

    // Address split: low bits address a macro word, high bits select a row of macros.
    logic [   EXT_W-1:0]            addr_ext;
    assign addr_ext   = EXT_W'(addr);
    assign macro_addr = addr_ext[M_ADDR_W-1:0];
    if (ROWS > 1) begin : g_rows
      assign row_sel = addr_ext[M_ADDR_W+:ROW_W];
    end else begin : g_one_row
      assign row_sel = '0;
    end
    assign wdata_pad = PAD_W'(wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_ce;
      assign row_ce = en && (row_sel == ROW_W'(r));
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == M_64X256) begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
              .rd_out (row_rdata[r][c*M_WIDTH+:M_WIDTH])
          );
        end else if (MACRO == M_128X64) begin : g_m
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
              .rd_out (row_rdata[r][c*M_WIDTH+:M_WIDTH])
          );
        end else if (MACRO == M_256X256) begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
              .rd_out (row_rdata[r][c*M_WIDTH+:M_WIDTH])
          );
        end else begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
              .rd_out (row_rdata[r][c*M_WIDTH+:M_WIDTH])
          );
        end
      end
    end

    // ---------------------------------------------------------------- read data
    // rd_q and row_sel_q only qualify rdata, which is undefined before the first read,
    // so they need no reset.
    always_ff @(posedge clk) begin
      rd_q <= en && !we;
    end

    always_ff @(posedge clk) begin
      if (en && !we) row_sel_q <= row_sel;
    end

    assign macro_rdata = row_rdata[row_sel_q][WIDTH-1:0];

    always_ff @(posedge clk) begin
      if (rd_q) hold_q <= macro_rdata;
    end

    assign rdata = rd_q ? macro_rdata : hold_q;
  end
`endif

  if (!USE_MACRO) begin : g_flops
    // ---------------------------------------------------------------- behavioral model
    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) mem_q[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (en && !we) rdata_q <= mem_q[addr];
    end

    assign rdata = rdata_q;
  end

endmodule
