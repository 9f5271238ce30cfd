// ut_dv_axi_chk: AXI4 manager-port rules and invariants at one port of ut_dma_top.
// AxVALID and WVALID hold with a stable payload until accepted; RREADY is never low while
// RVALID is high; WVALID never drops inside a burst; WLAST on the last beat of its AW; no
// INCR burst crosses 4 KB; bursts at most MAX_RD_BEATS / MAX_WR_BEATS; full-width size
// (a single-beat write may be narrower, as the MSI write);
// FIXED bursts (if allowed) at a word address and at most 16 beats; IDs below ID_LIMIT;
// read and write bursts in flight within their limits; no VALID while the core reset is
// low (after the first sampled reset edge). With WSTRB_RULES (the data port), the write
// strobes of each burst against its AW: every beat has a strobe; INCR: the bytes of a burst
// are contiguous from AWADDR (beat 0 from the address's lane up to the top lane unless it is
// the last, middle beats full, the last beat from lane 0); FIXED: every beat from lane 0,
// full but the last. Failures are reported through the bench's report (the test ends with
// FAIL).
// Bound to ut_dma_top (ut_dv_top_bind); checker logic only, no design state.
module ut_dv_axi_chk #(
    parameter string PORT            = "axi",
    parameter int    DW              = 64,     // data width
    parameter int    AW              = 32,     // address width
    parameter int    IDW             = 6,
    parameter int    MAX_RD_BEATS    = 8,
    parameter int    MAX_WR_BEATS    = 8,
    parameter int    MAX_RD_INFLIGHT = 4,
    parameter int    MAX_WR_INFLIGHT = 4,
    parameter int    ID_LIMIT        = 16,
    parameter bit    FIXED_OK        = 1'b1,
    parameter bit    WSTRB_RULES     = 1'b0
) (
    input logic            clk,
    input logic            rst_n,
    // write address
    input logic [ IDW-1:0] awid,
    input logic [  AW-1:0] awaddr,
    input logic [     7:0] awlen,
    input logic [     2:0] awsize,
    input logic [     1:0] awburst,
    input logic            awvalid,
    input logic            awready,
    // write data
    input logic [  DW-1:0] wdata,
    input logic [DW/8-1:0] wstrb,
    input logic            wlast,
    input logic            wvalid,
    input logic            wready,
    // write response
    input logic            bvalid,
    input logic            bready,
    // read address
    input logic [ IDW-1:0] arid,
    input logic [  AW-1:0] araddr,
    input logic [     7:0] arlen,
    input logic [     2:0] arsize,
    input logic [     1:0] arburst,
    input logic            arvalid,
    input logic            arready,
    // read data
    input logic            rvalid,
    input logic            rready,
    input logic            rlast
);
  import ut_pkg::*;
  import ut_dv_pkg::*;

  localparam int BPB = DW / 8;
  localparam int SIZE_LOG = $clog2(BPB);

  // ---------------------------------------------------------------- checker state
  int rd_inflight;
  int wr_inflight;
  bit w_in_burst;
  int w_beat;
  int aw_len_q    [$];  // AW accepted, lengths of bursts whose W is not complete
  int w_ahead     [$];  // W bursts complete before their AW (lengths)

  function automatic bit crosses_4k(logic [AW-1:0] a, logic [7:0] len);
    longint unsigned start;
    longint unsigned last;
    start = 64'(a);
    last  = (start & ~(64'(BPB) - 1)) + (64'(len) + 1) * 64'(BPB) - 1;
    return (start >> 12) != (last >> 12);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_inflight <= 0;
      wr_inflight <= 0;
      w_in_burst  <= 1'b0;
      w_beat      <= 0;
    end else begin
      if (arvalid && arready && !(rvalid && rready && rlast)) rd_inflight <= rd_inflight + 1;
      if (!(arvalid && arready) && rvalid && rready && rlast) rd_inflight <= rd_inflight - 1;
      if (awvalid && awready && !(bvalid && bready)) wr_inflight <= wr_inflight + 1;
      if (!(awvalid && awready) && bvalid && bready) wr_inflight <= wr_inflight - 1;
      if (wvalid && wready) begin
        w_in_burst <= !wlast;
        w_beat     <= wlast ? 0 : w_beat + 1;
      end
    end
  end

  // WLAST against the length of the AW the beats belong to (W may run ahead of AW). Bursts
  // pair in order: an AW takes the oldest W burst that ran ahead, else it waits in aw_len_q;
  // a WLAST takes the oldest waiting AW, else it waits in w_ahead. At most one of the two
  // queues holds entries. Same-cycle AW and WLAST: the AW is applied first. If W bursts ran
  // ahead, the AW belongs to the oldest of them (older than the burst ending now), and the
  // ending burst joins w_ahead; if AWs wait, the new AW goes behind them and the ending burst
  // takes the oldest; if both queues are empty, the AW and the ending burst are the same burst.
  always @(posedge clk) begin
    int len;
    if (!rst_n) begin
      aw_len_q.delete();
      w_ahead.delete();
    end else begin
      if (awvalid && awready) begin
        if (w_ahead.size() > 0) begin
          len = w_ahead.pop_front();
          if (len != int'(awlen) + 1) begin
            ut_dv_report::error(
                $sformatf(
                "%s port: WLAST on beat %0d of a %0d-beat burst", PORT, len, int'(awlen) + 1));
          end
        end else begin
          aw_len_q.push_back(int'(awlen) + 1);
        end
      end
      if (wvalid && wready && wlast) begin
        if (aw_len_q.size() > 0) begin
          len = aw_len_q.pop_front();
          if (w_beat + 1 != len) begin
            ut_dv_report::error(
                $sformatf("%s port: WLAST on beat %0d of a %0d-beat burst", PORT, w_beat + 1, len));
          end
        end else begin
          w_ahead.push_back(w_beat + 1);
        end
      end
    end
  end

  // ---------------------------------------------------------------- write strobes
  // AWs in handshake order and W beats (which may run ahead of their AW), matched in order.
  longint unsigned           st_aw_addr [$];
  int                        st_aw_len  [$];
  bit                        st_aw_fixed[$];
  logic            [BPB-1:0] st_w_strb  [$];
  bit                        st_w_last  [$];
  int                        st_beat;

  // Strobes of beat k of a burst (lowest lane f of the address) are legal.
  function automatic bit strb_ok(logic [BPB-1:0] s, int f, int k, int len, bit fixed);
    logic [  BPB:0] lo_ones;  // lanes 0 .. top set in s form one run from lane 0
    logic [BPB-1:0] shifted;
    if (s == '0) return 1'b0;
    if (fixed) begin
      lo_ones = {1'b0, s};
      if (((lo_ones + 1'b1) & lo_ones) != '0) return 1'b0;  // not lanes 0..n-1
      return (k == len - 1) || s == '1;
    end
    if (k > 0 && k < len - 1) return s == '1;
    if (k == 0) begin
      if ((s & ((BPB'(1) << f) - 1'b1)) != '0) return 1'b0;  // below the address's lane
      shifted = s >> f;
      lo_ones = {1'b0, shifted};
      if (((lo_ones + 1'b1) & lo_ones) != '0) return 1'b0;  // a hole above lane f
      if (len > 1) return s[BPB-1];  // runs to the top lane when more beats follow
      return 1'b1;
    end
    lo_ones = {1'b0, s};  // last beat of several: lanes 0..n-1
    return ((lo_ones + 1'b1) & lo_ones) == '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      st_aw_addr.delete();
      st_aw_len.delete();
      st_aw_fixed.delete();
      st_w_strb.delete();
      st_w_last.delete();
      st_beat = 0;
    end else if (WSTRB_RULES) begin
      if (awvalid && awready) begin
        st_aw_addr.push_back(64'(awaddr));
        st_aw_len.push_back(int'(awlen) + 1);
        st_aw_fixed.push_back(awburst == AXI_BURST_FIXED);
      end
      if (wvalid && wready) begin
        st_w_strb.push_back(wstrb);
        st_w_last.push_back(wlast);
      end
      while (st_aw_addr.size() > 0 && st_w_strb.size() > 0) begin
        if (!strb_ok(
                st_w_strb[0], int'(st_aw_addr[0] % 64'(BPB)), st_beat, st_aw_len[0], st_aw_fixed[0]
            )) begin
          ut_dv_report::error($sformatf(
                              "%s port: WSTRB 0x%0h on beat %0d of a %s burst at 0x%0h (%0d beats)",
                              PORT,
                              st_w_strb[0],
                              st_beat,
                              st_aw_fixed[0] ? "FIXED" : "INCR",
                              st_aw_addr[0],
                              st_aw_len[0]
                              ));
        end
        if (st_w_last[0] || st_beat + 1 >= st_aw_len[0]) begin
          void'(st_aw_addr.pop_front());
          void'(st_aw_len.pop_front());
          void'(st_aw_fixed.pop_front());
          st_beat = 0;
        end else begin
          st_beat = st_beat + 1;
        end
        void'(st_w_strb.pop_front());
        void'(st_w_last.pop_front());
      end
    end
  end

  // No VALID while the core reset is low, from the second sampled edge of a reset on (at
  // the first edge a flop whose reset saw no falling edge may still hold its random
  // initial value). Nothing is checked before the first sampled reset assertion: the
  // counter and the flag start from known values, not from the random initial state.
  int reset_edges = 0;
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    if (rst_n === 1'b1) reset_edges <= 0;
    else if (rst_n === 1'b0 && reset_edges < 2) reset_edges <= reset_edges + 1;
    if (reset_seen && rst_n === 1'b0 && reset_edges >= 1 && (arvalid || awvalid || wvalid)) begin
      ut_dv_report::error(
          $sformatf(
          "%s port: VALID high during reset (AR %0d AW %0d W %0d)", PORT, arvalid, awvalid, wvalid
          ));
    end
  end

  // ---------------------------------------------------------------- handshake rules
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ) && $stable(
      arid
  ) && $stable(
      arburst
  ) && $stable(
      arsize
  ))
  else ut_dv_report::error($sformatf("%s port: AR withdrawn or changed before ARREADY", PORT));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ) && $stable(
      awid
  ) && $stable(
      awburst
  ) && $stable(
      awsize
  ))
  else ut_dv_report::error($sformatf("%s port: AW withdrawn or changed before AWREADY", PORT));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ))
  else ut_dv_report::error($sformatf("%s port: W withdrawn or changed before WREADY", PORT));

  // ---------------------------------------------------------------- invariants
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rready)
  else ut_dv_report::error($sformatf("%s port: RREADY low while RVALID is high", PORT));

  a_wvalid_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n) w_in_burst |-> wvalid)
  else ut_dv_report::error($sformatf("%s port: WVALID dropped inside a write burst", PORT));

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && arburst == AXI_BURST_INCR |-> !crosses_4k(
      araddr, arlen
  ))
  else
    ut_dv_report::error(
        $sformatf("%s port: read burst at 0x%0h, %0d beats, crosses 4 KB", PORT, araddr, arlen + 1
        ));

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && awburst == AXI_BURST_INCR |-> !crosses_4k(
      awaddr, awlen
  ))
  else ut_dv_report::error($sformatf("%s port: write burst at 0x%0h crosses 4 KB", PORT, awaddr));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> int'(arlen) < MAX_RD_BEATS)
  else
    ut_dv_report::error(
        $sformatf("%s port: read burst of %0d beats over %0d", PORT, arlen + 1, MAX_RD_BEATS));

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> int'(awlen) < MAX_WR_BEATS)
  else
    ut_dv_report::error(
        $sformatf("%s port: write burst of %0d beats over %0d", PORT, awlen + 1, MAX_WR_BEATS));

  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> int'(arsize) == SIZE_LOG)
  else ut_dv_report::error($sformatf("%s port: read burst size is not the port width", PORT));

  a_aw_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> int'(awsize) == SIZE_LOG || awlen == 0 && int'(awsize) < SIZE_LOG)
  else ut_dv_report::error($sformatf("%s port: write burst size is not the port width", PORT));

  a_ar_type :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arburst == AXI_BURST_INCR || FIXED_OK && arburst == AXI_BURST_FIXED)
  else ut_dv_report::error($sformatf("%s port: read burst type %0d not allowed", PORT, arburst));

  a_aw_type :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awburst == AXI_BURST_INCR || FIXED_OK && awburst == AXI_BURST_FIXED)
  else ut_dv_report::error($sformatf("%s port: write burst type %0d not allowed", PORT, awburst));

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && arburst == AXI_BURST_FIXED |-> arlen < 16 && araddr[SIZE_LOG-1:0] == '0)
  else ut_dv_report::error($sformatf("%s port: FIXED read off a word address or too long", PORT));

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && awburst == AXI_BURST_FIXED |-> awlen < 16 && awaddr[SIZE_LOG-1:0] == '0)
  else ut_dv_report::error($sformatf("%s port: FIXED write off a word address or too long", PORT));

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> int'(arid) < ID_LIMIT)
  else ut_dv_report::error($sformatf("%s port: ARID %0d at or above %0d", PORT, arid, ID_LIMIT));

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> int'(awid) < ID_LIMIT)
  else ut_dv_report::error($sformatf("%s port: AWID %0d at or above %0d", PORT, awid, ID_LIMIT));

  a_rd_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) rd_inflight <= MAX_RD_INFLIGHT)
  else
    ut_dv_report::error(
        $sformatf(
        "%s port: %0d read bursts in flight, at most %0d", PORT, rd_inflight, MAX_RD_INFLIGHT));

  a_wr_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) wr_inflight <= MAX_WR_INFLIGHT)
  else
    ut_dv_report::error(
        $sformatf(
        "%s port: %0d write bursts in flight, at most %0d", PORT, wr_inflight, MAX_WR_INFLIGHT));
endmodule
