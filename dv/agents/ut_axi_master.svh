// ut_axi_master: small AXI4 manager used only by the self-test of the memory model.
// Requests are queued with read() and write(); AR and AW are issued in request order with
// VALID held until READY; W follows its AW beat by beat (w_gap_pct inserts WVALID gaps,
// inside a burst when the test asks for the violation). RREADY is high in rready_pct
// percent of the cycles. Completed bursts are kept, in completion order, in done_q.
class ut_axi_master;
  virtual ut_axi_if  vif;
  int                bytes_per_beat;
  int                rready_pct                                                          = 100;
  int                w_gap_pct                                                           = 0;
  ut_axi_burst       done_q         [ $];  // completed bursts in completion order

  local ut_rng       rng;
  local ut_axi_burst ar_req_q       [ $];
  local ut_axi_burst aw_req_q       [ $];
  local ut_axi_burst w_q            [ $];  // AW accepted or issued, W beats to send
  local ut_axi_burst rd_wait        [64]                                            [$];
  local ut_axi_burst wr_wait        [64]                                            [$];
  local ut_axi_burst ar_cur;
  local ut_axi_burst aw_cur;
  local int          w_beat;
  local bit          rready_q;
  local bit          wvalid_q;

  function new(virtual ut_axi_if vif, int bytes_per_beat, longint unsigned seed);
    this.vif            = vif;
    this.bytes_per_beat = bytes_per_beat;
    rng                 = new(seed, 4242);
  endfunction

  function ut_axi_burst read(int id, longint unsigned addr, int beats, logic [1:0] burst);
    ut_axi_burst b;
    b       = new();
    b.id    = 6'(id);
    b.addr  = addr;
    b.len   = beats;
    b.burst = burst;
    b.size  = 3'($clog2(bytes_per_beat));
    ar_req_q.push_back(b);
    return b;
  endfunction

  function ut_axi_burst write(int id, longint unsigned addr, logic [1:0] burst,
                              logic [ut_cfg_pkg::DATA_W-1:0] data[$],
                              logic [ut_pkg::DATA_BYTES-1:0] strb[$]);
    ut_axi_burst b;
    b          = new();
    b.is_write = 1'b1;
    b.id       = 6'(id);
    b.addr     = addr;
    b.len      = data.size();
    b.burst    = burst;
    b.size     = 3'($clog2(bytes_per_beat));
    b.wdata    = data;
    b.wstrb    = strb;
    aw_req_q.push_back(b);
    return b;
  endfunction

  function bit idle();
    int n;
    n = ar_req_q.size() + aw_req_q.size() + w_q.size();
    foreach (rd_wait[i]) n += rd_wait[i].size();
    foreach (wr_wait[i]) n += wr_wait[i].size();
    return n == 0 && ar_cur == null && aw_cur == null;
  endfunction

  task run();
    vif.mst_cb.arvalid <= 1'b0;
    vif.mst_cb.awvalid <= 1'b0;
    vif.mst_cb.wvalid  <= 1'b0;
    vif.mst_cb.rready  <= 1'b0;
    vif.mst_cb.bready  <= 1'b1;
    forever begin
      @(vif.mst_cb);
      step();
    end
  endtask

  local function void step();
    // handshakes of the cycle that ends now
    if (ar_cur != null && vif.mst_cb.arready === 1'b1) begin
      rd_wait[ar_cur.id].push_back(ar_cur);
      ar_cur = null;
    end
    if (aw_cur != null && vif.mst_cb.awready === 1'b1) begin
      wr_wait[aw_cur.id].push_back(aw_cur);
      aw_cur = null;
    end
    if (wvalid_q && vif.mst_cb.wready === 1'b1) begin
      w_beat++;
      if (w_beat == w_q[0].len) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end
    if (rready_q && vif.mst_cb.rvalid === 1'b1) take_r();
    if (vif.mst_cb.bvalid === 1'b1) take_b();
    // next cycle
    if (ar_cur == null && ar_req_q.size() > 0) ar_cur = ar_req_q.pop_front();
    if (aw_cur == null && aw_req_q.size() > 0) begin
      aw_cur = aw_req_q.pop_front();
      w_q.push_back(aw_cur);
    end
    drive_ax();
    wvalid_q = w_q.size() > 0 && !rng.chance(w_gap_pct);
    if (wvalid_q) begin
      vif.mst_cb.wvalid <= 1'b1;
      vif.mst_cb.wdata  <= w_q[0].wdata[w_beat];
      vif.mst_cb.wstrb  <= w_q[0].wstrb[w_beat];
      vif.mst_cb.wlast  <= (w_beat == w_q[0].len - 1);
    end else begin
      vif.mst_cb.wvalid <= 1'b0;
    end
    rready_q = rng.chance(rready_pct);
    vif.mst_cb.rready <= rready_q;
  endfunction

  local function void drive_ax();
    vif.mst_cb.arvalid <= (ar_cur != null);
    if (ar_cur != null) begin
      vif.mst_cb.arid    <= ar_cur.id;
      vif.mst_cb.araddr  <= ut_cfg_pkg::ADDR_W'(ar_cur.addr);
      vif.mst_cb.arlen   <= 8'(ar_cur.len - 1);
      vif.mst_cb.arsize  <= ar_cur.size;
      vif.mst_cb.arburst <= ar_cur.burst;
      vif.mst_cb.arlock  <= 1'b0;
      vif.mst_cb.arcache <= 4'b0011;
      vif.mst_cb.arprot  <= 3'b000;
      vif.mst_cb.arqos   <= 4'd0;
    end
    vif.mst_cb.awvalid <= (aw_cur != null);
    if (aw_cur != null) begin
      vif.mst_cb.awid    <= aw_cur.id;
      vif.mst_cb.awaddr  <= ut_cfg_pkg::ADDR_W'(aw_cur.addr);
      vif.mst_cb.awlen   <= 8'(aw_cur.len - 1);
      vif.mst_cb.awsize  <= aw_cur.size;
      vif.mst_cb.awburst <= aw_cur.burst;
      vif.mst_cb.awlock  <= 1'b0;
      vif.mst_cb.awcache <= 4'b0011;
      vif.mst_cb.awprot  <= 3'b000;
      vif.mst_cb.awqos   <= 4'd0;
    end
  endfunction

  local function void take_r();
    int          id;
    ut_axi_burst b;
    id = int'(vif.mst_cb.rid);
    if (rd_wait[id].size() == 0) begin
      ut_dv_report::error($sformatf("axi master: R beat for ID %0d with no read outstanding", id));
      return;
    end
    b = rd_wait[id][0];
    b.rdata.push_back(vif.mst_cb.rdata);
    b.rresp.push_back(vif.mst_cb.rresp);
    b.beats_done++;
    if ((vif.mst_cb.rlast === 1'b1) != (b.beats_done == b.len)) begin
      ut_dv_report::error($sformatf(
                          "axi master: RLAST wrong on beat %0d of %s", b.beats_done, b.sprint()));
    end
    if (b.beats_done == b.len) begin
      b.done_cycle = vif.mst_cb.cycle;
      void'(rd_wait[id].pop_front());
      done_q.push_back(b);
    end
  endfunction

  local function void take_b();
    int          id;
    ut_axi_burst b;
    id = int'(vif.mst_cb.bid);
    if (wr_wait[id].size() == 0) begin
      ut_dv_report::error($sformatf("axi master: B for ID %0d with no write outstanding", id));
      return;
    end
    b            = wr_wait[id].pop_front();
    b.resp       = vif.mst_cb.bresp;
    b.done_cycle = vif.mst_cb.cycle;
    done_q.push_back(b);
  endfunction
endclass
