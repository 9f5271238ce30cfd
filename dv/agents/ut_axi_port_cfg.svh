// ut_axi_port_cfg: settings of one port of the AXI4 memory model.
// Latencies in cycles (AR handshake to the first R beat, last W beat to B), random stall
// percentages of AR, AW, W and gap percentage of RVALID and BVALID, out-of-order return
// across IDs and read interleaving (beat by beat across IDs with interleave_other; each ID's
// beats stay in order, off by default), the protocol limits checked on every burst, and the
// error ranges answering SLVERR, DECERR or EXOKAY. Tests change fields at any time; the
// port reads them every cycle.
class ut_axi_port_cfg;
  string          name                   = "axi";
  int             bytes_per_beat         = 16;
  int             rd_latency             = 4;
  int             rd_latency_jitter      = 0;  // extra 0..jitter cycles per burst
  int             wr_latency             = 2;
  int             ar_stall_pct           = 0;
  int             aw_stall_pct           = 0;
  int             w_stall_pct            = 0;
  int             r_gap_pct              = 0;
  int             b_gap_pct              = 0;
  bit             reorder                = 1'b1;  // IDs return in random order, each ID in order
  int             interleave_pct         = 0;  // chance to switch bursts between two beats
  bit             interleave_other       = 1'b0;  // a switch picks another ID when one is ready
  int             max_rd_beats           = 8;  // configured maximum read burst length
  int             max_wr_beats           = 8;
  int             max_rd_outstanding     = 0;  // AR held low at this many bursts; 0 = no limit
  bit             fixed_allowed          = 1'b1;
  int             id_limit               = 64;  // IDs must be below this
  bit             rready_required        = 1'b1;  // RVALID waiting for RREADY is a violation
  bit             bready_required        = 1'b0;
  bit             full_middle_strb       = 1'b1;  // middle beats of INCR writes have all strobes
  bit             violation_fatal        = 1'b1;  // protocol violations are test errors
  ut_resp_range_t ranges            [$];

  function new(string name, int bytes_per_beat);
    this.name           = name;
    this.bytes_per_beat = bytes_per_beat;
  endfunction

  function void add_range(longint unsigned lo, longint unsigned hi, logic [1:0] resp,
                          bit on_read = 1'b1, bit on_write = 1'b1);
    ut_resp_range_t r;
    r.lo       = lo;
    r.hi       = hi;
    r.resp     = resp;
    r.on_read  = on_read;
    r.on_write = on_write;
    ranges.push_back(r);
  endfunction

  // Response of an access to the bytes [lo, hi]: the first range that overlaps them.
  function logic [1:0] resp_of(longint unsigned lo, longint unsigned hi, bit is_write);
    foreach (ranges[i]) begin
      if ((is_write ? ranges[i].on_write : ranges[i].on_read) &&
          lo <= ranges[i].hi && hi >= ranges[i].lo) begin
        return ranges[i].resp;
      end
    end
    return ut_pkg::AXI_RESP_OKAY;
  endfunction
endclass
