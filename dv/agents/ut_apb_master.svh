// ut_apb_master: APB4 manager BFM on pclk.
// One access at a time (callers from several processes are serialized): setup phase, then
// access phase held until PREADY; PRDATA and PSLVERR are taken in the PREADY cycle.
// PSLVERR is reported as an error unless the caller expected it. PREADY low for more than
// timeout_cycles fails the test. An access cut by the APB reset returns ok = 0, no error.
class ut_apb_master;
  virtual ut_apb_if vif;
  int               timeout_cycles                                         = 4000;
  int               accesses;
  int               slverr_seen;
  int               wait_cycles_max;  // longest PREADY wait of one access
  local bit         busy;

  function new(virtual ut_apb_if vif);
    this.vif = vif;
  endfunction

  task init();
    vif.mst_cb.psel    <= 1'b0;
    vif.mst_cb.penable <= 1'b0;
    vif.mst_cb.paddr   <= '0;
    vif.mst_cb.pwrite  <= 1'b0;
    vif.mst_cb.pwdata  <= '0;
    vif.mst_cb.pstrb   <= '0;
    vif.mst_cb.pprot   <= '0;
  endtask

  // One transfer; returns ok = 0 when the APB reset cut it.
  task access (input bit wr, input logic [15:0] addr, input logic [31:0] wdata,
               input logic [3:0] strb, output logic [31:0] rdata, output bit slverr, output bit ok);
    int waited;
    while (busy) @(vif.mst_cb);
    busy   = 1'b1;
    ok     = 1'b0;
    slverr = 1'b0;
    rdata  = '0;
    @(vif.mst_cb);
    vif.mst_cb.psel    <= 1'b1;
    vif.mst_cb.penable <= 1'b0;
    vif.mst_cb.paddr   <= addr;
    vif.mst_cb.pwrite  <= wr;
    vif.mst_cb.pwdata  <= wr ? wdata : 32'h0;
    vif.mst_cb.pstrb   <= wr ? strb : 4'h0;
    vif.mst_cb.pprot   <= 3'b000;
    @(vif.mst_cb);
    vif.mst_cb.penable <= 1'b1;
    waited = 0;
    forever begin
      @(vif.mst_cb);
      if (vif.mst_cb.presetn !== 1'b1) break;
      if (vif.mst_cb.pready === 1'b1) begin
        ok     = 1'b1;
        rdata  = vif.mst_cb.prdata;
        slverr = (vif.mst_cb.pslverr === 1'b1);
        break;
      end
      waited++;
      if (waited > timeout_cycles) begin
        ut_dv_report::error(
            $sformatf(
            "apb: PREADY stayed low for %0d cycles (%s 0x%04h)", waited, wr ? "write" : "read", addr
            ));
        ut_dv_report::finish();
      end
    end
    if (waited > wait_cycles_max) wait_cycles_max = waited;
    vif.mst_cb.psel    <= 1'b0;
    vif.mst_cb.penable <= 1'b0;
    accesses++;
    if (slverr) slverr_seen++;
    busy = 1'b0;
  endtask

  task write(logic [15:0] addr, logic [31:0] data, bit expect_err = 1'b0, logic [3:0] strb = 4'hF);
    logic [31:0] rd;
    bit          err;
    bit          ok;
    access (1'b1, addr, data, strb, rd, err, ok);
    if (ok && err != expect_err) begin
      ut_dv_report::error(
          $sformatf(
          "apb: write 0x%08h to 0x%04h gave PSLVERR=%0d, expected %0d", data, addr, err, expect_err
          ));
    end
  endtask

  task read(input logic [15:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    bit ok;
    access (1'b0, addr, 32'h0, 4'h0, data, err, ok);
    if (ok && err != expect_err) begin
      ut_dv_report::error(
          $sformatf("apb: read of 0x%04h gave PSLVERR=%0d, expected %0d", addr, err, expect_err));
    end
  endtask
endclass
