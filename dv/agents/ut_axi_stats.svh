// ut_axi_stats: statistics of one port of the AXI4 memory model.
// Bursts and beats per ID, stall cycles per channel, bursts in flight (now and the most),
// cycles with RVALID high and RREADY low, and protocol violations.
class ut_axi_stats;
  int    rd_bursts_per_id                                          [64];
  int    wr_bursts_per_id                                          [64];
  int    rd_bursts;
  int    wr_bursts;
  int    rd_beats;
  int    wr_beats;
  int    fixed_rd_bursts;
  int    fixed_wr_bursts;
  int    ar_stall_cycles;  // ARVALID high, ARREADY low
  int    aw_stall_cycles;
  int    w_stall_cycles;
  int    rd_inflight;  // AR accepted, last R beat not yet accepted
  int    rd_inflight_max;
  int    wr_inflight;  // AW accepted, B not yet accepted
  int    wr_inflight_max;
  int    rvalid_wait_cycles;  // RVALID high and RREADY low
  int    bvalid_wait_cycles;
  int    rd_err_beats;
  int    wr_err_bursts;
  int    violations;
  string last_violation;

  function void clear();
    foreach (rd_bursts_per_id[i]) rd_bursts_per_id[i] = 0;
    foreach (wr_bursts_per_id[i]) wr_bursts_per_id[i] = 0;
    rd_bursts          = 0;
    wr_bursts          = 0;
    rd_beats           = 0;
    wr_beats           = 0;
    fixed_rd_bursts    = 0;
    fixed_wr_bursts    = 0;
    ar_stall_cycles    = 0;
    aw_stall_cycles    = 0;
    w_stall_cycles     = 0;
    rd_inflight_max    = rd_inflight;
    wr_inflight_max    = wr_inflight;
    rvalid_wait_cycles = 0;
    bvalid_wait_cycles = 0;
    rd_err_beats       = 0;
    wr_err_bursts      = 0;
    violations         = 0;
    last_violation     = "";
  endfunction

  function string sprint(string name);
    return $sformatf(
        {
          "%s: %0d read bursts (%0d FIXED), %0d beats, %0d write bursts, ",
          "%0d beats, AR stalls %0d, in flight max %0d rd %0d wr, ",
          "RVALID waiting %0d, violations %0d"
        },
        name,
        rd_bursts,
        fixed_rd_bursts,
        rd_beats,
        wr_bursts,
        wr_beats,
        ar_stall_cycles,
        rd_inflight_max,
        wr_inflight_max,
        rvalid_wait_cycles,
        violations
    );
  endfunction
endclass
