// ut_test_ecc_base: common frame of the SEC-DED ECC tests (Registers, "SEC-DED ECC"). The
// register addresses of memory m's block, the field values of ECC_INJ, and the stored-word
// layout of the completion writer's two memories as its unit page gives them (transfer
// entry: early code [3:0], CRC_EXPECT, CRC_CMP, CRC_EN, IRQ, EOP, BYTES, USER_TAG, PHASE,
// DESC_INDEX; response: code [3:0], write-side flag [4], zero-byte flag [5], BYTES, EOP;
// check bits above the data bits).
virtual class ut_test_ecc_base extends ut_test_grp_base;
  // Completion transfer entry: data bits and the position of BYTES bit 0.
  localparam int XFER_BYTES_LSB = 4 + 32 + 1 + 1 + 1 + 1;
  localparam int XFER_DW = XFER_BYTES_LSB + BYTES_W + 32 + 1 + IDX_W;
  // Completion response queue entry: code, write-side flag, zero-byte flag, BYTES, EOP.
  localparam int RESP_DW = 4 + 1 + 1 + BYTES_W + 1;
  // The completion queues' error address: {channel, slot}.
  localparam int CPL_SLOT_BITS = $clog2(CPL_DEPTH);

  function new(ut_env env, string name);
    super.new(env, name);
  endfunction

  static function logic [15:0] ecc_reg(int m, logic [3:0] off);
    return ECC_MEM_BASE + 16'(m) * ECC_MEM_SIZE + 16'(off);
  endfunction

  // ECC_INJ value: arm, every, double, bit positions.
  static function logic [31:0] inj_value(bit arm, bit every, bit dbl, int bit0, int bit1 = 0);
    return (32'(arm) << ECC_INJ_ARM) | (32'(every) << ECC_INJ_EVERY) |
           (32'(dbl) << ECC_INJ_DOUBLE) | (32'(bit1 & 10'h3FF) << ECC_INJ_BIT1_LSB) |
           (32'(bit0 & 10'h3FF) << ECC_INJ_BIT0_LSB);
  endfunction

  // ERR_ADDR of a completion queue error of channel c at queue slot s.
  static function logic [31:0] cpl_err_addr(int c, int s, bit ue);
    return (32'h1 << ECC_ERR_ADDR_VALID) | (32'(ue) << ECC_ERR_ADDR_UE) |
           32'((c << CPL_SLOT_BITS) | (s % CPL_DEPTH));
  endfunction

  // The record at ring slot s of channel c's completion ring, as the memory holds it.
  function ut_cpl_rec cpl_rec_at(int c, int s);
    ut_cpl_rec       r;
    byte unsigned    b [16];
    longint unsigned a;
    a = env.sw.cpl_base[c] + 64'(16 * s);
    for (int i = 0; i < 16; i++) b[i] = env.mem.read_byte(a + 64'(i));
    r = new();
    r.from_bytes(b);
    return r;
  endfunction

  // Wait up to 20,000 cycles until descriptors k0..k1 of ex have all their write responses.
  task wait_written(ut_exp_desc ex[$], int k0, int k1, string what);
    longint unsigned t0;
    bit              ok;
    t0 = env.now();
    forever begin
      ok = 1'b1;
      for (int k = k0; k <= k1; k++) if (!ex[k].wr_done) ok = 1'b0;
      if (ok || env.now() - t0 > 20000) break;
      env.wait_cycles(1);
    end
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: descriptors %0d to %0d not written", name, what, k0, k1)
    ));
  endtask

  // The name of an error code.
  static function string code_name(bit [3:0] v);
    err_e e;
    e = err_e'(v);
    return e.name();
  endfunction

  // Clear every ECC counter, error address and status bit.
  task ecc_clear_all();
    for (int m = 0; m < ECC_MEMS; m++) begin
      env.sw.wr(ecc_reg(m, ECC_CE_CNT), 32'h0);
      env.sw.wr(ecc_reg(m, ECC_UE_CNT), 32'h0);
      env.sw.wr(ecc_reg(m, ECC_ERR_ADDR), 32'h1 << ECC_ERR_ADDR_VALID);
    end
    env.sw.wr(REG_ECC_STATUS, (32'h1 << ECC_STATUS_CE) | (32'h1 << ECC_STATUS_UE));
  endtask

  // Every memory's counters read 0 except those named, which read the given counts.
  task expect_counts(int m_ce, int n_ce, int m_ue, int n_ue, string what);
    for (int m = 0; m < ECC_MEMS; m++) begin
      expect_reg(ecc_reg(m, ECC_CE_CNT), (m == m_ce) ? 32'(n_ce) : 32'h0, $sformatf(
                 "%s: ECC_CE_CNT(%0d)", what, m));
      expect_reg(ecc_reg(m, ECC_UE_CNT), (m == m_ue) ? 32'(n_ue) : 32'h0, $sformatf(
                 "%s: ECC_UE_CNT(%0d)", what, m));
    end
  endtask

  // Wait until ECC_INJ(m).ARM reads 0; ok = 0 on timeout (core cycles).
  task wait_arm_clear(input int m, input int timeout, output bit ok);
    logic            [31:0] v;
    longint unsigned        t0;
    t0 = env.now();
    ok = 1'b0;
    while (env.now() - t0 < longint'(timeout)) begin
      env.sw.rd(ecc_reg(m, ECC_INJ), v);
      if (!v[ECC_INJ_ARM]) begin
        ok = 1'b1;
        return;
      end
    end
  endtask
endclass
