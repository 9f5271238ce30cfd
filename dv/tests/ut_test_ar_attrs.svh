// ar_attrs: AXI_ATTR at the ports. Up to four channels get distinct CACHE, PROT and QOS
// values (AXI_ATTR written while STOPPED and read back); each moves packets of several
// bursts. Every data-port AR of a channel and every descriptor-port AR of its fetches carry
// ARCACHE, ARPROT and ARQOS equal to the channel's AXI_ATTR (Descriptor fetcher,
// "Interfaces"; Read engine, "Command decode"), and so does every descriptor-port AW of its
// completion records (Completion writer, "Interfaces"); ARLOCK is 0. The values are changed
// with the channels stopped and the traffic repeated. Not covered here: AWCACHE, AWPROT and
// AWQOS of the data port (write side).
class ut_ar_attrs_log extends ut_axi_observer;
  ut_axi_burst d_ar[$];
  ut_axi_burst d_aw[$];

  virtual function void ar_accepted(string port, ut_axi_burst b);
    if (port == "desc") d_ar.push_back(b);
  endfunction

  virtual function void aw_accepted(string port, ut_axi_burst b);
    if (port == "desc") d_aw.push_back(b);
  endfunction
endclass

class ut_test_ar_attrs extends ut_test_base;
  function new(ut_env env);
    super.new(env, "ar_attrs");
    watchdog_cycles = 200000;
  endfunction

  local function bit [11:0] attr_of(int c, int round);
    bit [3:0] cache;
    bit [2:0] prot;
    bit [3:0] qos;
    cache = 4'(c * 5 + 3 + round * 7);
    prot  = 3'(c + 1 + round * 3);
    qos   = 4'(c * 3 + 1 + round * 5);
    return {qos, 1'b0, prot, cache};
  endfunction

  local function void check_b(string what, ut_axi_burst b, bit [11:0] a);
    void'(ut_dv_report::check(
        b.cache == a[3:0] && b.prot == a[6:4] && b.qos == a[11:8] && b.lock == 1'b0,
        $sformatf(
            {
              "%s: %s %s: CACHE 0x%0h PROT %0d QOS 0x%0h LOCK %0d, ",
              "AXI_ATTR CACHE 0x%0h PROT %0d QOS 0x%0h"
            },
            name,
            what,
            b.sprint(),
            b.cache,
            b.prot,
            b.qos,
            b.lock,
            a[3:0],
            a[6:4],
            a[11:8])
    ));
  endfunction

  virtual task body();
    ut_ar_attrs_log        log;
    int                    nch;
    int                    n_rec;
    ut_exp_desc            e;
    bit             [11:0] a;
    log = new();
    env.dport.add_observer(log);
    nch = (NUM_CH < 4) ? NUM_CH : 4;
    for (int c = 0; c < nch; c++) env.sw.setup_chan(c, 4);
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < nch; c++) begin
        env.sw.wr(env.sw.ch_reg(c, CH_AXI_ATTR), 32'(attr_of(c, round)));
        expect_reg(env.sw.ch_reg(c, CH_AXI_ATTR), 32'(attr_of(c, round)), $sformatf(
                   "ch%0d AXI_ATTR", c));
        env.sw.start(c);
      end
      env.mon.clear();
      log.d_ar.delete();
      log.d_aw.delete();
      for (int c = 0; c < nch; c++) begin
        for (int i = 0; i < 3; i++) begin
          post1e(c, data_base(c) + 64'(round * 8 + i) * 64'h1000 + 64'(7 * i),
                 64'((i + 1) * BURST_BYTES + 5), 1'b1, 1'b1, 1'b0, e);
        end
        env.sw.ring(c);
      end
      finish_and_check(60000);
      n_rec = 0;
      for (int c = 0; c < nch; c++) begin
        a = attr_of(c, round);
        void'(ut_dv_report::check(
            env.mon.data_ar[c].size() > 0, $sformatf("%s: ch%0d: no data AR", name, c)
        ));
        foreach (env.mon.data_ar[c][i])
        check_b($sformatf("ch%0d data AR", c), env.mon.data_ar[c][i], a);
        foreach (log.d_ar[i])
        if (int'(log.d_ar[i].id) == c) check_b($sformatf("ch%0d descriptor AR", c), log.d_ar[i], a);
        foreach (log.d_aw[i]) begin
          if (env.model.ch[c].in_cpl_ring(log.d_aw[i].addr)) begin
            check_b($sformatf("ch%0d record AW", c), log.d_aw[i], a);
            n_rec++;
          end
        end
      end
      void'(ut_dv_report::check(
          log.d_ar.size() >= nch && n_rec >= nch,
          $sformatf(
              "%s: %0d descriptor ARs and %0d record AWs seen", name, log.d_ar.size(), n_rec)
      ));
      for (int c = 0; c < nch; c++) begin
        env.sw.halt(c);
        expect_stopped(c);
        env.flush_chan(c);
      end
    end
  endtask
endclass
