// cov_keyhole: keyhole sources of exactly one burst (word-aligned and unaligned start, a
// window in the last word before a 4 KB boundary, a 2-D keyhole whose strides are ignored)
// and of more than 4 KB (4 KB + 1 byte, 5,000 bytes and 12 KB + 7), with incrementing
// transfers between them. The window returns the next word of its backing range per beat, so
// the scoreboards see the model's bytes only if every beat was a FIXED read of the window.
// The test also checks every read burst of the channel, in order, against an independent
// split (keyhole: FIXED bursts of at most the burst length at the word address), and fails
// unless a keyhole descriptor of one burst was read as exactly one full FIXED burst and one
// of more than 4 KB as more than 4 KB of FIXED beats.
class ut_test_cov_keyhole extends ut_test_base;
  function new(ut_env env);
    super.new(env, "cov_keyhole");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_desc                   ds              [$];
    ut_desc                   d;
    ut_exp_desc               e;
    ut_test_cov_rows::burst_t exp             [$];
    ut_test_cov_rows::burst_t one             [$];
    longint unsigned          win             [2];
    longint unsigned          lens            [$];
    longint unsigned          wb;
    longint unsigned          bb;
    int                       one_burst_descs;
    int                       over_4k_descs;
    int                       fixed_beats;
    wb     = 64'(DATA_BYTES);
    bb     = 64'(BURST_BYTES);
    win[0] = data_base(0) + 64'h20_0000;
    win[1] = data_base(0) + 64'h30_0000 - wb;  // last word before a 4 KB boundary
    for (int w = 0; w < 2; w++) begin
      void'(env.mem.add_window(win[w], win[w] + wb - 1,
                               data_base(0) + 64'h40_0000 + 64'(w) * 64'h10_0000, 64'h10_0000));
    end
    open_chan(0, 5);
    env.mon.clear();
    lens = '{bb, 64'h1001, 64'd5000, 64'(3 * 4096 + 7)};
    foreach (lens[i]) begin
      for (int w = 0; w < 2; w++) begin
        for (int off = 0; off < 2; off++) begin
          d = ut_desc::make(win[w] + ((off == 0) ? 64'd0 : 64'(DATA_BYTES / 2 + 1)), lens[i]);
          d.src_keyhole = 1'b1;
          d.user_tag = 32'h4B10_0000 | 32'(i * 16 + w * 2 + off);
          ds.push_back(d);
        end
      end
      ds.push_back(ut_desc::make(data_base(0) + 64'h1000 + 64'(i) * 64'h8000 + 64'd9, lens[i]));
    end
    // a 2-D keyhole of one-burst rows: the strides are ignored, the rows follow each other
    d              = ut_desc::make(win[0], bb);
    d.src_keyhole  = 1'b1;
    d.y_count      = 16'd3;
    d.src_y_stride = 4096;
    d.user_tag     = 32'h4B1F_0000;
    ds.push_back(d);
    one_burst_descs = 0;
    over_4k_descs   = 0;
    foreach (ds[i]) begin
      env.sw.post(0, ds[i], e);
      void'(ut_dv_report::check(
          e.err == ERR_OK, $sformatf("%s: descriptor %0d predicted with code %0d", name, i, e.err)
      ));
      ut_test_cov_rows::split(ds[i], exp);
      one.delete();
      ut_test_cov_rows::split(ds[i], one);
      if (ds[i].src_keyhole && ds[i].x_len == 32'(bb) && ds[i].src_addr % wb == 0 &&
          ds[i].y_count == 1 && one.size() == 1 && one[0].beats == BURST_BEATS)
        one_burst_descs++;
      fixed_beats = 0;
      foreach (one[j]) if (one[j].fixed) fixed_beats += one[j].beats;
      if (ds[i].src_keyhole && fixed_beats * DATA_BYTES > 4096) over_4k_descs++;
      if (i % 5 == 4) env.sw.ring(0);
    end
    env.sw.ring(0);
    finish_and_check(350000);
    // the bursts the engine issued are the split above, in order (this makes the counts
    // below counts of bursts seen on the port)
    void'(ut_test_cov_rows::check_bursts(env, 0, exp, name));
    void'(ut_dv_report::check(
        one_burst_descs >= 2 && over_4k_descs >= 6,
        $sformatf(
            "%s: %0d keyhole descriptors read as one full FIXED burst, %0d over 4 KB of %s",
            name,
            one_burst_descs,
            over_4k_descs,
            "FIXED beats")
    ));
  endtask
endclass
