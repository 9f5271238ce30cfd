// ut_cov: functional coverage of the bench (plain coverpoints and crosses).
// Descriptor shapes (length class, rows, planes, stride signs, keyhole, early code), start
// and end offsets in a word, chain lengths, read response codes by beat position, sink
// backpressure (mode and wait), channels with read bursts in flight, and read bursts in
// flight as the port-visible measure of landing slots in use. Sampled by the model, the
// scoreboards and the AXI monitor; read from the coverage data file of the run.
// Write side (S2MM, sampled by the model as it places ingress bytes): write bursts (INCR or
// FIXED, full or trimmed, first-lane group, single or several beats, response), descriptor
// ends (EOP, no byte, code, position of the failing burst), ingress beats (count class,
// TLAST, keep_err), drops at a packet start or inside a packet, misrouted packets (TDEST
// beyond the channels or a channel that is not S2MM).
class ut_cov;
  // sampled values
  int x_cls;
  int y_cls;
  int z_cls;
  int ys_sign;
  int zs_sign;
  int keyhole;
  int early;
  int start_off;
  int end_off;
  int start_grp;
  int end_grp;
  int chain_len;
  int chain_err;
  int resp;
  int resp_pos;
  int sink_mode;
  int wait_cls;
  int beat_bytes_cls;
  int chans_inflight;
  int rd_inflight;
  // write side
  int wb_fixed;
  int wb_trimmed;
  int wb_lane_grp;
  int wb_multi;
  int wb_resp;
  int wd_eop;
  int wd_empty;
  int wd_err;
  int wd_fail_pos;
  int ib_case;
  int drop_mid;
  int route_beyond;

  covergroup cg_shape;
    cp_x: coverpoint x_cls {
      bins one_byte = {0};
      bins below_beat = {1};
      bins one_beat = {2};
      bins below_burst = {3};
      bins one_burst = {4};
      bins some_bursts = {5};
      bins over_4k = {6};
    }
    cp_y: coverpoint y_cls {bins one = {0}; bins many = {1};}
    cp_z: coverpoint z_cls {bins one = {0}; bins many = {1};}
    cp_ys: coverpoint ys_sign {bins negative = {0}; bins zero = {1}; bins positive = {2};}
    cp_zs: coverpoint zs_sign {bins negative = {0}; bins zero = {1}; bins positive = {2};}
    cp_keyhole: coverpoint keyhole {bins incr = {0}; bins keyhole = {1};}
    cp_early: coverpoint early {
      bins ok = {0}; bins internal = {3}; bins rd_decode = {2}; bins format = {6};
    }
    x_len_rows: cross cp_x, cp_y;
    x_strides: cross cp_ys, cp_zs;
    x_len_keyhole: cross cp_x, cp_keyhole;
  endgroup

  covergroup cg_offsets;
    cp_start: coverpoint start_off {bins lane[] = {[0 : ut_pkg::DATA_BYTES - 1]};}
    cp_end: coverpoint end_off {bins lane[] = {[0 : ut_pkg::DATA_BYTES - 1]};}
    cp_start_grp: coverpoint start_grp {bins grp[] = {[0 : 7]};}
    cp_end_grp: coverpoint end_grp {bins grp[] = {[0 : 7]};}
    x_start_end: cross cp_start_grp, cp_end_grp;
  endgroup

  covergroup cg_chain;
    cp_len: coverpoint chain_len {
      bins len[] = {[1 : ut_cfg_pkg::PREFETCH]}; bins over = {[ut_cfg_pkg::PREFETCH + 1 : $]};
    }
    cp_err: coverpoint chain_err {bins clean = {0}; bins with_error = {1};}
    x_len_err: cross cp_len, cp_err;
  endgroup

  covergroup cg_resp;
    cp_resp: coverpoint resp {
      bins okay = {0}; bins exokay = {1}; bins slverr = {2}; bins decerr = {3};
    }
    cp_pos: coverpoint resp_pos {
      bins first = {0}; bins middle = {1}; bins last = {2}; bins single = {3};
    }
    x_resp_pos: cross cp_resp, cp_pos;
  endgroup

  covergroup cg_sink;
    cp_mode: coverpoint sink_mode {
      bins always_ready = {0}; bins percent = {1}; bins held_low = {2}; bins before_beat = {3};
    }
    cp_wait: coverpoint wait_cls {
      bins none = {0};
      bins short_wait = {1};
      bins mid_wait = {2};
      bins long_wait = {3};
      bins thousands = {4};
    }
    cp_beat_bytes: coverpoint beat_bytes_cls {bins partial = {0}; bins full = {1};}
    x_mode_wait: cross cp_mode, cp_wait;
  endgroup

  covergroup cg_inflight;
    cp_chans: coverpoint chans_inflight {bins n[] = {[1 : ut_cfg_pkg::NUM_CH]};}
    cp_bursts: coverpoint rd_inflight {
      bins n[] = {[1 : ut_cfg_pkg::RD_BURSTS]}; bins over = {[ut_cfg_pkg::RD_BURSTS + 1 : $]};
    }
  endgroup

  covergroup cg_wburst;
    cp_fixed: coverpoint wb_fixed {bins incr = {0}; bins fixed = {1};}
    cp_trimmed: coverpoint wb_trimmed {bins full = {0}; bins trimmed = {1};}
    cp_lane: coverpoint wb_lane_grp {bins grp[] = {[0 : 3]};}
    cp_multi: coverpoint wb_multi {bins single = {0}; bins several = {1};}
    cp_resp: coverpoint wb_resp {
      bins okay = {0}; bins exokay = {1}; bins slverr = {2}; bins decerr = {3};
    }
    x_fixed_trimmed: cross cp_fixed, cp_trimmed;
    x_lane_multi: cross cp_lane, cp_multi;
  endgroup

  covergroup cg_wdesc;
    cp_eop: coverpoint wd_eop {bins filled = {0}; bins pkt_end = {1};}
    cp_empty: coverpoint wd_empty {bins bytes = {0}; bins no_byte = {1};}
    cp_err: coverpoint wd_err {bins wr_slave = {4}; bins wr_decode = {5}; bins stream_format = {9};}
    cp_pos: coverpoint wd_fail_pos {
      bins first = {0}; bins middle = {1}; bins last = {2}; bins single = {3};
    }
    x_eop_empty: cross cp_eop, cp_empty;
    x_err_pos: cross cp_err, cp_pos;
  endgroup

  covergroup cg_in_beat;
    cp_case: coverpoint ib_case {
      bins full_middle = {0};
      bins full_last = {1};
      bins partial_last = {2};
      bins empty_last = {3};
      bins keep_hole = {4};
      bins short_middle = {5};
      bins empty_middle = {6};
    }
  endgroup

  covergroup cg_in_drop;
    cp_drop: coverpoint drop_mid {bins at_start = {0}; bins in_packet = {1};}
  endgroup

  covergroup cg_in_route;
    cp_route: coverpoint route_beyond {bins not_s2mm = {0}; bins beyond = {1};}
  endgroup

  function new();
    cg_wburst   = new();
    cg_wdesc    = new();
    cg_in_beat  = new();
    cg_in_drop  = new();
    cg_in_route = new();
    cg_shape    = new();
    cg_offsets  = new();
    cg_chain    = new();
    cg_resp     = new();
    cg_sink     = new();
    cg_inflight = new();
  endfunction

  static function int sign_cls(int v);
    return (v < 0) ? 0 : ((v == 0) ? 1 : 2);
  endfunction

  function void sample_desc(ut_exp_desc e);
    longint unsigned x;
    x = longint'(e.d.x_len);
    x_cls = (x <= 1) ? 0 : (x < 64'(ut_pkg::DATA_BYTES)) ? 1 :
            (x == 64'(ut_pkg::DATA_BYTES)) ? 2 : (x < 64'(ut_pkg::BURST_BYTES)) ? 3 :
            (x == 64'(ut_pkg::BURST_BYTES)) ? 4 : (x <= 4096) ? 5 : 6;
    y_cls = (e.d.y_count > 1) ? 1 : 0;
    z_cls = (e.d.z_count > 1) ? 1 : 0;
    ys_sign = (e.d.y_count > 1) ? sign_cls(e.d.src_y_stride) : 1;
    zs_sign = (e.d.z_count > 1) ? sign_cls(e.d.src_z_stride) : 1;
    keyhole = int'(e.d.src_keyhole);
    early = (e.rec_bytes == 0) ? int'(e.err) : 0;
    cg_shape.sample();
    if (e.data.size() > 0 && !e.d.src_keyhole) begin
      start_off = int'(e.d.src_addr % 64'(ut_pkg::DATA_BYTES));
      end_off   = int'((e.d.src_addr + x - 1) % 64'(ut_pkg::DATA_BYTES));
      start_grp = start_off * 8 / ut_pkg::DATA_BYTES;
      end_grp   = end_off * 8 / ut_pkg::DATA_BYTES;
      cg_offsets.sample();
    end
  endfunction

  function void sample_chain(int len, bit has_err);
    chain_len = len;
    chain_err = int'(has_err);
    cg_chain.sample();
  endfunction

  function void sample_resp(logic [1:0] r, int beat, int beats);
    resp     = int'(r);
    resp_pos = (beats == 1) ? 3 : (beat == 0) ? 0 : (beat == beats - 1) ? 2 : 1;
    cg_resp.sample();
  endfunction

  function void sample_sink(ut_ready_mode_e mode, int waited, int nbytes);
    sink_mode = int'(mode);
    wait_cls = (waited == 0) ? 0 : (waited < 4) ? 1 : (waited < 32) ? 2 : (waited < 1000) ? 3 : 4;
    beat_bytes_cls = (nbytes == ut_cfg_pkg::STREAM_W / 8) ? 1 : 0;
    cg_sink.sample();
  endfunction

  function void sample_inflight(int chans, int bursts);
    chans_inflight = chans;
    rd_inflight    = bursts;
    cg_inflight.sample();
  endfunction

  // ---------------------------------------------------------------- write side
  function void sample_wburst(ut_exp_wburst x);
    wb_fixed    = int'(x.fixed);
    wb_trimmed  = int'(x.fill < x.nbytes);
    wb_lane_grp = int'((x.addr % 64'(ut_pkg::DATA_BYTES)) * 4 / 64'(ut_pkg::DATA_BYTES));
    wb_multi    = int'(x.beats() > 1);
    wb_resp     = int'(x.resp);
    cg_wburst.sample();
  endfunction

  function void sample_wdesc(ut_exp_desc e, int fail_pos);
    int n;
    n = e.bursts.size();
    wd_eop = int'(e.wr_eop);
    wd_empty = int'(e.wr_fill == 0);
    wd_err = int'(e.err);
    wd_fail_pos = (fail_pos < 0) ? -1 : (n == 1) ? 3 : (fail_pos == 0) ? 0 :
                  (fail_pos == n - 1) ? 2 : 1;
    cg_wdesc.sample();
  endfunction

  // hole: a TKEEP one above the leading ones
  function void sample_in_beat(int count, bit last, bit keep_err, bit hole);
    if (count == ut_cfg_pkg::STREAM_W / 8) ib_case = last ? 1 : 0;
    else if (!keep_err) ib_case = (count == 0) ? 3 : 2;
    else if (hole) ib_case = 4;
    else ib_case = (count > 0) ? 5 : 6;
    cg_in_beat.sample();
  endfunction

  function void sample_drop(bit in_packet);
    drop_mid = int'(in_packet);
    cg_in_drop.sample();
  endfunction

  function void sample_route(bit beyond);
    route_beyond = int'(beyond);
    cg_in_route.sample();
  endfunction

  // Called by the egress scoreboard; the sink supplies mode and wait.
  ut_axis_sink sink;

  function void sample_beat(int tid, int nbytes, bit last);
    if (sink != null) sample_sink(sink.get_mode(), sink.last_wait, nbytes);
  endfunction
endclass
