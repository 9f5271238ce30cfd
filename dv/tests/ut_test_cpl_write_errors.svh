// cpl_write_errors: error responses to completion record writes and MSI writes on the
// descriptor port (error ranges of the descriptor port, writes only). Specified (Completion
// writer, "Error handling"; Formats, "Error codes"; Registers, GERR and the level
// interrupt): a record or MSI write answered other than OKAY writes no record, sets
// GERR.CPL_WRITE (record) or GERR.MSI_WRITE (MSI), is not repeated and still counts as
// retired (CPL_IDX counts it); error events of the channel are only descriptor read errors
// and records with a code other than OK, so the channel stays RUNNING with nothing in
// ERR_LOG; GERR drives the level line. The content of a record whose write failed is not
// specified and is not checked. The bench's memory does not commit a write answered with an
// error and the completion scoreboard skips it, so the test takes each failing record out
// of the channel's expected records before the doorbell, and takes each failing MSI out of
// the MSI count the model predicts. Phases on channel 0 (CONT_ON_ERR clear): SLVERR on the
// second of four records; DECERR on the middle one of three; batching (BATCH.SIZE 4) with
// all four records of the batch answered SLVERR; descriptors after the range is removed;
// then MSI per IRQ-flagged descriptor (COAL_COUNT 1): SLVERR and DECERR on the MSI (the
// record is written, IRQ_STATUS.CPL set, GERR.MSI_WRITE only), a failing record of a flagged
// descriptor (its interrupt still fires, the MSI is written, GERR.CPL_WRITE only), and a
// flagged descriptor with no range (the MSI written, GERR clear).
class ut_test_cpl_write_errors extends ut_test_base;
  localparam bit [31:0] MSI_DATA = 32'h5EED_C0DE;
  int n_posted;

  function new(ut_env env);
    super.new(env, "cpl_write_errors");
  endfunction

  // Completion record address of ring slot idx of channel 0.
  function longint unsigned rec_addr(int idx);
    return env.sw.cpl_base[0] + 64'(16 * idx);
  endfunction

  // The failing record of e will not be written: take it out of the expected records.
  function void drop_record(ut_exp_desc e);
    int k;
    k = -1;
    foreach (env.model.ch[0].exp_q[i]) if (env.model.ch[0].exp_q[i] == e) k = i;
    void'(ut_dv_report::check(
        k >= 0, $sformatf("%s: the record of index %0d is not expected", name, e.index)
    ));
    if (k >= 0) env.model.ch[0].exp_q.delete(k);
  endfunction

  // Descriptor-port write bursts seen so far (monitor) that cover byte address a.
  function void aws_at(longint unsigned a, ref ut_axi_burst q[$]);
    q.delete();
    foreach (env.mon.desc_aw[i]) begin
      if (a >= env.mon.desc_aw[i].addr &&
          a < env.mon.desc_aw[i].addr + 64'(env.mon.desc_aw[i].len * DESC_STRB_W))
        q.push_back(env.mon.desc_aw[i]);
    end
  endfunction

  // Exactly one write burst covered byte address a, its B returned with response resp.
  task expect_one_write(longint unsigned a, logic [1:0] resp, string what);
    ut_axi_burst     q  [$];
    longint unsigned t0;
    t0 = env.now();
    forever begin
      aws_at(a, q);
      if ((q.size() > 0 && q[0].done_cycle != 0) || env.now() - t0 > 5000) break;
      env.wait_cycles(1);
    end
    env.wait_cycles(20);
    aws_at(a, q);
    void'(ut_dv_report::check(
        q.size() == 1,
        $sformatf(
            "%s: %s: %0d write bursts at 0x%0h, expected 1", name, what, q.size(), a)
    ));
    if (q.size() > 0) begin
      void'(ut_dv_report::check(
          q[0].done_cycle != 0 && q[0].resp == resp,
          $sformatf(
              "%s: %s: write at 0x%0h answered %0d (B done %0d), expected %0d",
              name,
              what,
              a,
              q[0].resp,
              q[0].done_cycle != 0,
              resp)
      ));
    end
  endtask

  // GERR reads exp (bits 2:0), the level line follows it (channel interrupts off or clear),
  // the channel is RUNNING with nothing logged, CPL_IDX counts every record retired.
  task expect_after(logic [31:0] gerr_exp, string what);
    chan_state_e st;
    bit          stopped;
    bit          busy;
    env.wait_cycles(8);
    expect_reg(REG_GERR, gerr_exp, {what, ": GERR"}, 32'h7);
    void'(ut_dv_report::check(
        env.sys.irq === (gerr_exp != 0),
        $sformatf(
            "%s: %s: level line %b with GERR 0x%0h", name, what, env.sys.irq, gerr_exp)
    ));
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_RUNNING, $sformatf("%s: %s: state %s, expected RUNNING", name, what, st.name())
    ));
    expect_reg(env.sw.ch_reg(0, CH_ERR_LOG), 32'h0, {what, ": ERR_LOG.VALID"},
               32'h1 << ERR_LOG_VALID);
    expect_reg(env.sw.ch_reg(0, CH_CPL_IDX), 32'(n_posted), {what, ": CPL_IDX"});
  endtask

  // Post n one-dimensional descriptors of channel 0 (IRQ flag irq) into ex.
  task post_n(int n, bit irq, ref ut_exp_desc ex[$]);
    ut_exp_desc e;
    ex.delete();
    for (int i = 0; i < n; i++) begin
      post1e(0, data_base(0) + 64'(n_posted) * 64'h1000 + 64'(n_posted), 64'(DATA_BYTES + 3 * i),
             1'b1, 1'b1, irq, e);
      ex.push_back(e);
      n_posted++;
    end
  endtask

  task run_and_wait(string what);
    bit ok;
    env.sw.ring(0);
    env.wait_quiet(30000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: %s: descriptors not completed", name, what)));
  endtask

  task clear_gerr_check(logic [31:0] mask, string what);
    env.sw.clear_gerr(mask);
    expect_reg(REG_GERR, 32'h0, {what, ": GERR after the clear"}, 32'h7);
    env.wait_cycles(4);
    void'(ut_dv_report::check(
        env.sys.irq === 1'b0, $sformatf("%s: %s: level line high after the clears", name, what)
    ));
  endtask

  // Phase of one failing MSI: one IRQ-flagged descriptor, the MSI answered resp.
  task msi_phase(logic [1:0] resp, string what);
    ut_exp_desc ex[$];
    env.dcfg.ranges.delete();
    env.dcfg.add_range(env.sw.default_msi_addr(0), env.sw.default_msi_addr(0) + 3, resp, 1'b0,
                       1'b1);
    env.mon.clear();
    post_n(1, 1'b1, ex);
    run_and_wait(what);
    expect_one_write(env.sw.default_msi_addr(0), resp, {what, ": MSI"});
    // not written: the interrupt scoreboard never sees it
    env.model.ch[0].msi_expected--;
    void'(ut_dv_report::check(ex[0].recorded, $sformatf("%s: %s: record missing", name, what)));
    expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL, {what, ": IRQ_STATUS"});
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL);
    expect_after(32'h1 << GERR_MSI_WRITE, what);
    clear_gerr_check(32'h1 << GERR_MSI_WRITE, what);
  endtask

  virtual task body();
    ut_exp_desc ex [$];
    bit         ok;
    n_posted = 0;
    env.sw.setup_chan(0, 5, 1'b0);
    env.sw.start(0);
    // SLVERR on the record of the second descriptor
    post_n(4, 1'b0, ex);
    env.dcfg.add_range(rec_addr(1), rec_addr(1) + 15, AXI_RESP_SLVERR, 1'b0, 1'b1);
    drop_record(ex[1]);
    env.mon.clear();
    run_and_wait("record SLVERR");
    expect_one_write(rec_addr(1), AXI_RESP_SLVERR, "record SLVERR");
    void'(ut_dv_report::check(
        ex[0].recorded && !ex[1].recorded && ex[2].recorded && ex[3].recorded,
        $sformatf(
            "%s: record SLVERR: records %0d %0d %0d %0d, expected 1 0 1 1",
            name,
            ex[0].recorded,
            ex[1].recorded,
            ex[2].recorded,
            ex[3].recorded)
    ));
    expect_after(32'h1 << GERR_CPL_WRITE, "record SLVERR");
    expect_reg(REG_IRQ_SUMMARY, 32'h0, "record SLVERR: IRQ_SUMMARY");
    clear_gerr_check(32'h1 << GERR_CPL_WRITE, "record SLVERR");
    // DECERR on the middle record of three
    env.dcfg.ranges.delete();
    post_n(3, 1'b0, ex);
    env.dcfg.add_range(rec_addr(ex[1].index), rec_addr(ex[1].index) + 15, AXI_RESP_DECERR, 1'b0,
                       1'b1);
    drop_record(ex[1]);
    env.mon.clear();
    run_and_wait("record DECERR");
    expect_one_write(rec_addr(ex[1].index), AXI_RESP_DECERR, "record DECERR");
    void'(ut_dv_report::check(
        ex[0].recorded && ex[2].recorded,
        $sformatf(
            "%s: record DECERR: records around the failing one missing", name)
    ));
    expect_after(32'h1 << GERR_CPL_WRITE, "record DECERR");
    clear_gerr_check(32'h1 << GERR_CPL_WRITE, "record DECERR");
    // batching: every record of the batch answered SLVERR
    env.sw.halt(0);
    expect_stopped(0);
    env.flush_chan(0);
    env.sw.wr(REG_BATCH, {16'd64, 12'h0, 4'd4});
    env.sw.start(0);
    env.dcfg.ranges.delete();
    post_n(4, 1'b0, ex);
    env.dcfg.add_range(rec_addr(ex[0].index), rec_addr(ex[3].index) + 15, AXI_RESP_SLVERR, 1'b0,
                       1'b1);
    foreach (ex[i]) drop_record(ex[i]);
    env.mon.clear();
    run_and_wait("batch SLVERR");
    env.wait_cycles(200);
    foreach (ex[i]) expect_one_write(rec_addr(ex[i].index), AXI_RESP_SLVERR, "batch SLVERR");
    expect_after(32'h1 << GERR_CPL_WRITE, "batch SLVERR");
    clear_gerr_check(32'h1 << GERR_CPL_WRITE, "batch SLVERR");
    // the range removed: later descriptors complete with their records (batched)
    env.dcfg.ranges.delete();
    post_n(4, 1'b0, ex);
    run_and_wait("after the record errors");
    env.wait_cycles(200);
    foreach (ex[i]) begin
      void'(ut_dv_report::check(
          ex[i].recorded,
          $sformatf(
              "%s: after the record errors: record of index %0d missing", name, ex[i].index)
      ));
    end
    expect_after(32'h0, "after the record errors");
    // MSI writes
    env.sw.halt(0);
    expect_stopped(0);
    env.flush_chan(0);
    env.sw.wr(REG_BATCH, {16'd0, 12'h0, 4'd1});
    env.sw.setup_irq(0, 1'b1, 1'b1, 1, 0, MSI_DATA);
    env.sw.start(0);
    msi_phase(AXI_RESP_SLVERR, "MSI SLVERR");
    msi_phase(AXI_RESP_DECERR, "MSI DECERR");
    // a failing record of an IRQ-flagged descriptor still retires: interrupt and MSI
    env.dcfg.ranges.delete();
    post_n(1, 1'b1, ex);
    env.dcfg.add_range(rec_addr(ex[0].index), rec_addr(ex[0].index) + 15, AXI_RESP_SLVERR, 1'b0,
                       1'b1);
    drop_record(ex[0]);
    env.mon.clear();
    run_and_wait("flagged record SLVERR");
    expect_one_write(rec_addr(ex[0].index), AXI_RESP_SLVERR, "flagged record SLVERR");
    expect_one_write(env.sw.default_msi_addr(0), AXI_RESP_OKAY, "flagged record SLVERR: MSI");
    expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL,
               "flagged record SLVERR: IRQ_STATUS");
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL);
    expect_after(32'h1 << GERR_CPL_WRITE, "flagged record SLVERR");
    clear_gerr_check(32'h1 << GERR_CPL_WRITE, "flagged record SLVERR");
    // no range: record and MSI written, GERR clear
    env.dcfg.ranges.delete();
    env.mon.clear();
    post_n(1, 1'b1, ex);
    run_and_wait("last MSI");
    expect_one_write(env.sw.default_msi_addr(0), AXI_RESP_OKAY, "last MSI");
    void'(ut_dv_report::check(ex[0].recorded, $sformatf("%s: last MSI: record missing", name)));
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL);
    expect_after(32'h0, "last MSI");
    void'(ut_dv_report::check(
        env.irq_sb.msi_seen[0] == 2,
        $sformatf(
            "%s: %0d MSI writes answered OKAY, expected 2", name, env.irq_sb.msi_seen[0])
    ));
    finish_and_check(20000);
  endtask
endclass
