// cov_resp_pos: SLVERR, DECERR and EXOKAY on every beat position of a read burst: the first,
// a middle and the last beat of a full burst, a single-beat transfer inside one word, the
// one-beat head burst of a transfer that starts in the last word of a burst, and the
// one-beat tail burst of a transfer that ends one word past a burst; clean transfers of the
// same shapes between them. CONT_ON_ERR is set: every transfer is sent whole with TLAST and
// its record carries the model's code (RD_SLAVE for SLVERR and EXOKAY, RD_DECODE for
// DECERR). The test also takes every read burst the engine issued and, from the error ranges,
// the response of each of its beats, and fails unless each response type came on a first,
// middle, last and single beat.
class ut_test_cov_resp_pos extends ut_test_base;
  function new(ut_env env);
    super.new(env, "cov_resp_pos");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    logic            [1:0] resps    [3];
    longint unsigned       wb;
    longint unsigned       bb;
    longint unsigned       a;
    longint unsigned       r;
    longint unsigned       err_word;
    longint unsigned       src;
    longint unsigned       len;
    int                    hits     [4] [4];  // [response][position]
    int                    pos;
    ut_axi_burst           b;
    logic            [1:0] resp;
    string                 names    [4];
    wb    = 64'(DATA_BYTES);
    bb    = 64'(BURST_BYTES);
    a     = data_base(0) + 64'h10_0000;
    resps = '{AXI_RESP_SLVERR, AXI_RESP_DECERR, AXI_RESP_EXOKAY};
    names = '{"OKAY", "EXOKAY", "SLVERR", "DECERR"};
    env.sink.set_pct(80);
    env.mcfg.rd_latency        = 12;
    env.mcfg.rd_latency_jitter = 6;
    open_chan(0, 6, 1'b1);
    env.mon.clear();
    // region (t, k) at a + (8 t + k) x 4 KB; k selects the position
    for (int t = 0; t < 3; t++) begin
      for (int k = 0; k < 6; k++) begin
        r = a + 64'(8 * t + k) * 64'h1000;
        case (k)
          0: begin  // first beat of a full burst
            err_word = r;
            src      = r;
            len      = 2 * bb;
          end
          1: begin  // a middle beat
            err_word = r + 64'(BURST_BEATS / 2) * wb;
            src      = r + 64'd3;
            len      = 2 * bb;
          end
          2: begin  // the last beat
            err_word = r + bb - wb;
            src      = r;
            len      = 2 * bb - 64'd5;
          end
          3: begin  // a single-beat transfer inside one word
            err_word = r;
            src      = r + 64'd2;
            len      = wb / 2 - 64'd1;
          end
          4: begin  // the one-beat head burst of a longer transfer
            err_word = r + bb - wb;
            src      = r + bb - wb + 64'd3;
            len      = bb + wb;
          end
          default: begin  // the one-beat tail burst after a full burst
            err_word = r + bb;
            src      = r;
            len      = bb + 64'd7;
          end
        endcase
        env.mcfg.add_range(err_word, err_word + wb - 1, resps[t]);
        post1(0, src, len);
        // a clean transfer of the same shape, 128 KB further
        post1(0, src + 64'h2_0000, len);
      end
      env.sw.ring(0);
    end
    finish_and_check(250000);
    // response and position of every beat of every read burst issued
    foreach (hits[i, j]) hits[i][j] = 0;
    foreach (env.mon.data_ar[0][i]) begin
      b = env.mon.data_ar[0][i];
      for (int k = 0; k < b.len; k++) begin
        r    = b.beat_addr(k, DATA_BYTES) & ~(wb - 1);
        resp = env.mcfg.resp_of(r, r + wb - 1, 1'b0);
        pos  = (b.len == 1) ? 3 : (k == 0) ? 0 : (k == b.len - 1) ? 2 : 1;
        hits[resp][pos]++;
      end
    end
    for (int rr = 0; rr < 4; rr++) begin
      void'(ut_dv_report::check(
          hits[rr][0] > 0 && hits[rr][1] > 0 && hits[rr][2] > 0 && hits[rr][3] > 0,
          $sformatf(
              "%s: %s beats by position first/middle/last/single: %0d/%0d/%0d/%0d",
              name,
              names[rr],
              hits[rr][0],
              hits[rr][1],
              hits[rr][2],
              hits[rr][3])
      ));
    end
    void'(ut_dv_report::check(
        env.mon.resp_count[AXI_RESP_SLVERR] > 0 && env.mon.resp_count[AXI_RESP_DECERR] > 0 &&
                              env.mon.resp_count[AXI_RESP_EXOKAY] > 0,
        $sformatf(
            "%s: the port did not return every error type", name)
    ));
  endtask
endclass
