// ut_apb_slave: APB4 subordinate used only by the self-test of the APB master.
// 64 word registers with byte strobes, 0 to max_wait wait states per access (random), and
// PSLVERR for addresses at or above err_base.
class ut_apb_slave;
  virtual ut_apb_if        vif;
  logic             [31:0] regs    [64];
  int                      max_wait      = 3;
  logic             [15:0] err_base      = 16'h8000;
  local ut_rng             rng;

  function new(virtual ut_apb_if vif, longint unsigned seed);
    this.vif = vif;
    rng      = new(seed, 777);
    foreach (regs[i]) regs[i] = 32'h0;
  endfunction

  task run();
    int waits;
    vif.slv_cb.pready  <= 1'b0;
    vif.slv_cb.pslverr <= 1'b0;
    vif.slv_cb.prdata  <= '0;
    forever begin
      @(vif.slv_cb);
      if (vif.slv_cb.psel === 1'b1 && vif.slv_cb.penable !== 1'b1) begin
        // setup phase seen: answer after the wait states of the access phase
        waits = int'(rng.range(0, 64'(max_wait)));
        @(vif.slv_cb);
        repeat (waits) @(vif.slv_cb);
        respond();
        @(vif.slv_cb);
        vif.slv_cb.pready  <= 1'b0;
        vif.slv_cb.pslverr <= 1'b0;
      end
    end
  endtask

  local function void respond();
    logic [15:0] a;
    int          idx;
    a   = vif.slv_cb.paddr;
    idx = int'(a[7:2]);
    vif.slv_cb.pready <= 1'b1;
    if (a >= err_base) begin
      vif.slv_cb.pslverr <= 1'b1;
      vif.slv_cb.prdata  <= 32'hDEAD_BEEF;
    end else begin
      vif.slv_cb.pslverr <= 1'b0;
      if (vif.slv_cb.pwrite === 1'b1) begin
        for (int b = 0; b < 4; b++) begin
          if (vif.slv_cb.pstrb[b]) regs[idx][8*b+:8] = vif.slv_cb.pwdata[8*b+:8];
        end
      end
      vif.slv_cb.prdata <= regs[idx];
    end
  endfunction
endclass
