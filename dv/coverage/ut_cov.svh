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
// beyond the channels or a channel that is not S2MM), packet ends against buffer ends, TKEEP
// errors by beat position, ingress beats waiting for a buffer (drop mode or not), the write
// response of every write burst by its position in the descriptor (S2MM and MM2MM), the
// write burst limit (BURST.MAX_WR_LOG2 as written) with bursts at and below it.
// Copy path (MM2MM, sampled by the model at prediction): source and destination lane groups
// and the rotation between them, keyhole sides by length, read errors (response of the
// first failing source word by its position) and write errors (first failing destination
// burst by its position), and which side decided the code. Write credits, write-buffer
// shares and landing-pool lending are sampled inside the design (ut_cov_wbuf, ut_cov_lbuf).
// Fill descriptors (OPCODE FILL, sampled by the model at prediction): FILL_MODE, keyhole or
// INCR destination, 1-D, rows or planes, length class, lane groups of the head (first byte)
// and tail (last byte of a row) of an INCR destination, and the outcome: OK, the early
// codes (INTERNAL, WR_DECODE range, DESC_FORMAT) and the write-response codes (WR_SLAVE,
// WR_DECODE) with the position of the deciding burst.
// Rate regulators (sampled by their tests from what the bench saw): a burst with the bucket
// full (after an idle time of at least depth / rate), a channel stopped by an empty bucket
// (RATE = 0), held cycles counted (CNT_RATE_HELD above 0), a RATE change while running, each
// on the read or the write side. Channel groups (sampled by their tests): group page accesses
// by register class (RW, RO, RW1C, W1P, doorbell, group header) and result (reached its
// channel, read zero or write ignored, PSLVERR), and map writes taken or refused (a channel
// not STOPPED).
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
  int pe_kind;
  bit pe_in_beat;  // set by the model: the buffer filled inside an ingress beat
  int ke_case;
  int iw_case;
  int drop_last;
  int wp_dir;
  int wp_resp;
  int wp_pos;
  int wl_log2_at;
  // copy path
  int cp_src_grp;
  int cp_dst_grp;
  int cp_rot;
  int cp_rel;
  int cp_sides;
  int cp_len;
  int cp_dims;
  int ce_rd_resp;
  int ce_rd_pos;
  int ce_wr_resp;
  int ce_wr_pos;
  int ce_order;
  // fill
  int cf_mode;
  int cf_kh;
  int cf_dims;
  int cf_len;
  int cf_head;
  int cf_tail;
  int cf_err;
  int cf_resp;
  int cf_pos;
  ut_axi_port_cfg dport_cfg;  // data port: its error ranges give the copy's read responses
  // rate regulators and channel groups
  int rt_event;
  int rt_side;
  int gp_class;
  int gp_result;
  int gp_reassign;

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
    cp_last: coverpoint drop_last {bins more = {0}; bins last = {1};}
    x_drop_last: cross cp_drop, cp_last;
  endgroup

  // How an S2MM descriptor ended: its packet ended inside it (in a burst or at a burst's
  // end), exactly at its last byte, with no byte (empty last beat), or it filled first (at
  // a beat's end or inside a beat, whose rest goes to the next buffer).
  covergroup cg_pkt_end;
    cp_kind: coverpoint pe_kind {
      bins pkt_in_burst = {0};
      bins pkt_at_burst_end = {1};
      bins pkt_at_buf_end = {2};
      bins pkt_no_byte = {3};
      bins buf_at_beat_end = {4};
      bins buf_in_beat = {5};
    }
  endgroup

  // TKEEP errors (keep_err) by kind and the beat's place in its packet; a short or empty
  // beat with TLAST is packed, so those pairs do not exist.
  covergroup cg_in_keep;
    cp_case: coverpoint ke_case {
      bins hole_first = {0};
      bins hole_middle = {1};
      bins hole_last = {2};
      bins hole_only = {3};
      bins short_first = {4};
      bins short_middle = {5};
      bins empty_first = {8};
      bins empty_middle = {9};
    }
  endgroup

  // An ingress beat that finds no buffer and waits: drop mode off, or in drop mode the rest
  // of a packet begun in a buffer (a later beat, or the rest of its first beat).
  covergroup cg_in_wait;
    cp_case: coverpoint iw_case {
      bins no_drop_mode = {0}; bins begun_later_beat = {1}; bins begun_first_beat = {2};
    }
  endgroup

  // Write response of every write burst by its position in its descriptor.
  covergroup cg_wresp_pos;
    cp_dir: coverpoint wp_dir {bins s2mm = {0}; bins mm2mm = {1};}
    cp_resp: coverpoint wp_resp {
      bins okay = {0}; bins exokay = {1}; bins slverr = {2}; bins decerr = {3};
    }
    cp_pos: coverpoint wp_pos {
      bins first = {0}; bins middle = {1}; bins last = {2}; bins single = {3};
    }
    x_dir_resp_pos: cross cp_dir, cp_resp, cp_pos;
  endgroup

  // Write burst limit (BURST.MAX_WR_LOG2 as written; above log2(BURST_BEATS) it is clamped)
  // and whether a burst has the limit's length (value 2 x log2 + at_limit; at a limit of
  // one beat every burst has the limit's length).
  covergroup cg_wlimit;
    cp_log2_at: coverpoint wl_log2_at {
      bins lim0_at_limit = {1};
      bins lim1_below = {2};
      bins lim1_at_limit = {3};
      bins lim2_below = {4};
      bins lim2_at_limit = {5};
      bins lim3_below = {6};
      bins lim3_at_limit = {7};
    }
  endgroup

  // Copy descriptors (no early code): lane groups of source and destination start (INCR
  // sides), the rotation between them (destination lane minus source lane), their order,
  // keyhole sides by length, 1-D or 3-D.
  covergroup cg_copy;
    cp_src_grp: coverpoint cp_src_grp {bins grp[] = {[0 : 7]};}
    cp_dst_grp: coverpoint cp_dst_grp {bins grp[] = {[0 : 7]};}
    cp_rot: coverpoint cp_rot {bins rot[] = {[0 : ut_pkg::DATA_BYTES - 1]};}
    cp_rel: coverpoint cp_rel {bins src_below = {0}; bins same = {1}; bins src_above = {2};}
    cp_sides: coverpoint cp_sides {
      bins incr = {0}; bins src = {1}; bins dst = {2}; bins both = {3};
    }
    cp_len: coverpoint cp_len {bins below_word = {0}; bins below_burst = {1}; bins bursts = {2};}
    cp_dims: coverpoint cp_dims {bins one_d = {0}; bins rows = {1}; bins planes = {2};}
    x_lane_pairs: cross cp_src_grp, cp_dst_grp;
    x_sides_len: cross cp_sides, cp_len;
  endgroup

  // Copy errors: the read response of the first failing source word by its position among
  // the words read (a keyhole source reads one word), the response of the first failing
  // destination burst by its position, and which side decided the record's code.
  covergroup cg_copy_err;
    cp_rd_resp: coverpoint ce_rd_resp {bins exokay = {1}; bins slverr = {2}; bins decerr = {3};}
    cp_rd_pos: coverpoint ce_rd_pos {
      bins first = {0}; bins middle = {1}; bins last = {2}; bins single = {3}; bins keyhole = {4};
    }
    cp_wr_resp: coverpoint ce_wr_resp {bins exokay = {1}; bins slverr = {2}; bins decerr = {3};}
    cp_wr_pos: coverpoint ce_wr_pos {
      bins first = {0}; bins middle = {1}; bins last = {2}; bins single = {3};
    }
    cp_order: coverpoint ce_order {
      bins read_only = {0}; bins write_only = {1}; bins read_first = {2}; bins write_first = {3};
    }
    x_rd: cross cp_rd_resp, cp_rd_pos;
    x_wr: cross cp_wr_resp, cp_wr_pos;
  endgroup

  // Fill descriptors: shape, pattern mode and destination kind (no early code); head and
  // tail lane groups of INCR destinations (quarters of the word); outcome and, for a
  // write-response code, the position of the deciding burst.
  covergroup cg_fill;
    cf_mode: coverpoint cf_mode {bins byte_const = {0}; bins pattern64 = {1}; bins incr32 = {2};}
    cf_kh: coverpoint cf_kh {bins incr = {0}; bins keyhole = {1};}
    cf_dims: coverpoint cf_dims {bins one_d = {0}; bins rows = {1}; bins planes = {2};}
    cf_len: coverpoint cf_len {bins below_word = {0}; bins below_burst = {1}; bins bursts = {2};}
    cf_head: coverpoint cf_head {bins grp[] = {[0 : 3]};}
    cf_tail: coverpoint cf_tail {bins grp[] = {[0 : 3]};}
    x_mode_kh: cross cf_mode, cf_kh;
    x_mode_dims: cross cf_mode, cf_dims;
    x_mode_len: cross cf_mode, cf_len;
    x_head_tail: cross cf_head, cf_tail;
  endgroup

  covergroup cg_fill_err;
    cf_err: coverpoint cf_err {
      bins ok = {0};
      bins internal = {1};
      bins range = {2};
      bins desc_format = {3};
      bins wr_slave = {4};
      bins wr_decode = {5};
    }
    cf_resp: coverpoint cf_resp {bins wr_slave = {4}; bins wr_decode = {5};}
    cf_pos: coverpoint cf_pos {
      bins first = {0}; bins middle = {1}; bins last = {2}; bins single = {3};
    }
    x_resp_pos: cross cf_resp, cf_pos;
  endgroup

  covergroup cg_in_route;
    cp_route: coverpoint route_beyond {bins not_s2mm = {0}; bins beyond = {1};}
  endgroup

  covergroup cg_rate;
    cp_event: coverpoint rt_event {
      bins bucket_full = {0}; bins bucket_empty = {1}; bins held = {2}; bins rate_change = {3};
    }
    cp_side: coverpoint rt_side {bins rd = {0}; bins wr = {1};}
  endgroup

  covergroup cg_grp;
    cp_class: coverpoint gp_class {
      bins rw = {0};
      bins ro = {1};
      bins rw1c = {2};
      bins w1p = {3};
      bins doorbell = {4};
      bins header = {5};
    }
    cp_result: coverpoint gp_result {bins reached = {0}; bins ignored = {1}; bins slverr = {2};}
  endgroup

  covergroup cg_grp_map;
    cp_reassign: coverpoint gp_reassign {bins taken = {0}; bins refused = {1};}
  endgroup

  function new();
    cg_rate      = new();
    cg_grp       = new();
    cg_grp_map   = new();
    cg_wburst    = new();
    cg_wdesc     = new();
    cg_in_beat   = new();
    cg_in_drop   = new();
    cg_in_route  = new();
    cg_pkt_end   = new();
    cg_in_keep   = new();
    cg_in_wait   = new();
    cg_wresp_pos = new();
    cg_wlimit    = new();
    cg_copy      = new();
    cg_copy_err  = new();
    cg_fill      = new();
    cg_fill_err  = new();
    cg_shape     = new();
    cg_offsets   = new();
    cg_chain     = new();
    cg_resp      = new();
    cg_sink      = new();
    cg_inflight  = new();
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

  // A write burst planned under BURST.MAX_WR_LOG2 = log2 (as written): at the limit when it
  // has the limit's beats (clamped to BURST_BEATS).
  function void sample_wlimit(ut_exp_wburst x, int log2);
    int lim;
    lim        = (log2 < $clog2(ut_cfg_pkg::BURST_BEATS)) ? log2 : $clog2(ut_cfg_pkg::BURST_BEATS);
    wl_log2_at = 2 * log2 + int'(x.beats() == (1 << lim));
    cg_wlimit.sample();
  endfunction

  static function int pos_cls(int i, int n);
    return (n == 1) ? 3 : (i == 0) ? 0 : (i == n - 1) ? 2 : 1;
  endfunction

  function void sample_wdesc(ut_exp_desc e, int fail_pos);
    int n;
    if (e.fill) begin
      sample_fill(e, fail_pos);
      return;
    end
    n = e.bursts.size();
    wd_eop = int'(e.wr_eop);
    wd_empty = int'(e.wr_fill == 0);
    wd_err = int'(e.err);
    wd_fail_pos = (fail_pos < 0) ? -1 : (n == 1) ? 3 : (fail_pos == 0) ? 0 :
                  (fail_pos == n - 1) ? 2 : 1;
    cg_wdesc.sample();
    foreach (e.bursts[i]) begin
      wp_dir  = int'(e.copy);
      wp_resp = int'(e.bursts[i].resp);
      wp_pos  = pos_cls(i, n);
      cg_wresp_pos.sample();
    end
    if (e.copy) begin
      sample_copy(e);
    end else if (e.wr) begin
      if (e.wr_eop && e.wr_fill == 0) pe_kind = 3;
      else if (e.wr_eop && e.wr_fill == e.d.nbytes()) pe_kind = 2;
      else if (e.wr_eop) pe_kind = (e.bursts[n-1].fill < e.bursts[n-1].nbytes) ? 0 : 1;
      else pe_kind = pe_in_beat ? 5 : 4;
      if (e.wr_eop || e.wr_fill == e.d.nbytes()) cg_pkt_end.sample();
    end
    pe_in_beat = 1'b0;
  endfunction

  // ---------------------------------------------------------------- fill
  // A fill descriptor at prediction: fail_pos is the index of the deciding burst (-1: none).
  function void sample_fill(ut_exp_desc e, int fail_pos);
    ut_desc          d;
    longint unsigned w;
    longint unsigned x;
    d = e.d;
    w = 64'(ut_pkg::DATA_BYTES);
    x = longint'(d.x_len);
    if (e.rec_bytes == 0) begin
      // early code: no burst
      cf_err = (e.err == ERR_INTERNAL) ? 1 : (e.err == ERR_WR_DECODE) ? 2 :
               (e.err == ERR_DESC_FORMAT) ? 3 : -1;
      cf_resp = -1;
      cf_pos = -1;
      cg_fill_err.sample();
      return;
    end
    cf_mode = int'(d.fill_mode);
    cf_kh   = int'(d.dst_keyhole);
    cf_dims = (d.z_count > 1) ? 2 : (d.y_count > 1) ? 1 : 0;
    cf_len  = (d.nbytes() < w) ? 0 : (d.nbytes() < 64'(ut_pkg::BURST_BYTES)) ? 1 : 2;
    cf_head = d.dst_keyhole ? -1 : int'((d.dst_addr % w) * 4 / w);
    cf_tail = d.dst_keyhole ? -1 : int'(((d.dst_addr + x - 1) % w) * 4 / w);
    cg_fill.sample();
    cf_err  = (e.err == ERR_OK) ? 0 : (e.err == ERR_WR_SLAVE) ? 4 :
              (e.err == ERR_WR_DECODE) ? 5 : -1;
    cf_resp = (fail_pos < 0) ? -1 : cf_err;
    cf_pos = (fail_pos < 0) ? -1 : pos_cls(fail_pos, e.bursts.size());
    cg_fill_err.sample();
  endfunction

  // ---------------------------------------------------------------- copy path
  function void sample_copy(ut_exp_desc e);
    ut_desc                d;
    longint unsigned       words[$];
    longint unsigned       w;
    logic            [1:0] r;
    int                    nb;
    int                    sl;
    int                    dl;
    int                    rd_i;
    int                    wr_i;
    longint unsigned       x;
    d = e.d;
    x = longint'(d.nbytes());
    sl = int'(d.src_addr % 64'(ut_pkg::DATA_BYTES));
    dl = int'(d.dst_addr % 64'(ut_pkg::DATA_BYTES));
    cp_sides = int'(d.src_keyhole) + 2 * int'(d.dst_keyhole);
    cp_len = (x < 64'(ut_pkg::DATA_BYTES)) ? 0 : (x < 64'(ut_pkg::BURST_BYTES)) ? 1 : 2;
    cp_dims = (d.z_count > 1) ? 2 : (d.y_count > 1) ? 1 : 0;
    // lane groups and rotation of INCR sides only (a keyhole side packs from lane 0)
    cp_src_grp = d.src_keyhole ? -1 : sl * 8 / ut_pkg::DATA_BYTES;
    cp_dst_grp = d.dst_keyhole ? -1 : dl * 8 / ut_pkg::DATA_BYTES;
    cp_rot     = (d.src_keyhole || d.dst_keyhole) ? -1 :
                 (dl - sl + ut_pkg::DATA_BYTES) % ut_pkg::DATA_BYTES;
    cp_rel = (d.src_keyhole || d.dst_keyhole) ? -1 : (sl < dl) ? 0 : (sl == dl) ? 1 : 2;
    cg_copy.sample();
    // first failing source word, in read order, and its response
    ce_rd_resp = -1;
    ce_rd_pos  = -1;
    rd_i       = -1;
    if (dport_cfg != null) begin
      if (d.src_keyhole) begin
        w = d.src_addr & ~64'(ut_pkg::DATA_BYTES - 1);
        r = dport_cfg.resp_of(w, w + 64'(ut_pkg::DATA_BYTES) - 1, 1'b0);
        if (r != ut_pkg::AXI_RESP_OKAY) begin
          ce_rd_resp = int'(r);
          ce_rd_pos  = 4;
          rd_i       = 0;
        end
      end else begin
        ut_addr_gen::row_words(d, ut_pkg::DATA_BYTES, words);
        foreach (words[i]) begin
          r = dport_cfg.resp_of(words[i], words[i] + 64'(ut_pkg::DATA_BYTES) - 1, 1'b0);
          if (r != ut_pkg::AXI_RESP_OKAY) begin
            ce_rd_resp = int'(r);
            ce_rd_pos  = pos_cls(i, words.size());
            rd_i       = i;
            break;
          end
        end
      end
    end
    // first failing destination burst
    nb         = e.bursts.size();
    ce_wr_resp = -1;
    ce_wr_pos  = -1;
    wr_i       = -1;
    foreach (e.bursts[i]) begin
      if (e.bursts[i].resp != ut_pkg::AXI_RESP_OKAY) begin
        ce_wr_resp = int'(e.bursts[i].resp);
        ce_wr_pos  = pos_cls(i, nb);
        wr_i       = i;
        break;
      end
    end
    if (rd_i < 0 && wr_i < 0) return;
    if (wr_i < 0) ce_order = 0;
    else if (rd_i < 0) ce_order = 1;
    else ce_order = (e.err == ERR_RD_SLAVE || e.err == ERR_RD_DECODE) ? 2 : 3;
    cg_copy_err.sample();
  endfunction

  // hole: a TKEEP one above the leading ones
  function void sample_in_beat(int count, bit last, bit keep_err, bit hole);
    if (count == ut_cfg_pkg::STREAM_W / 8) ib_case = last ? 1 : 0;
    else if (!keep_err) ib_case = (count == 0) ? 3 : 2;
    else if (hole) ib_case = 4;
    else ib_case = (count > 0) ? 5 : 6;
    cg_in_beat.sample();
  endfunction

  // A beat with keep_err: its kind (hole, short, empty) and place in its packet.
  function void sample_in_keep(ut_in_beat b);
    int kind;
    int pos;
    if (!b.keep_err) return;
    kind    = b.hole ? 0 : (b.count > 0) ? 1 : 2;
    pos     = (b.pkt_first && b.last) ? 3 : b.pkt_first ? 0 : b.last ? 2 : 1;
    ke_case = 4 * kind + pos;
    cg_in_keep.sample();
  endfunction

  // The beat at the head of a channel's ingress queue waits for a buffer.
  function void sample_in_wait(bit drop_mode, ut_in_beat b);
    iw_case = !drop_mode ? 0 : (b.pkt_first && b.off > 0) ? 2 : 1;
    cg_in_wait.sample();
  endfunction

  function void sample_drop(bit in_packet, bit last);
    drop_mid  = int'(in_packet);
    drop_last = int'(last);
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

  // Rate regulators: ev 0 bucket full at a burst, 1 bucket empty, 2 held cycles counted,
  // 3 RATE change while running; wr: the write side (S2MM).
  function void sample_rate(int ev, bit wr);
    rt_event = ev;
    rt_side  = int'(wr);
    cg_rate.sample();
  endfunction

  // Channel groups: a group page access of register class cls (0 RW, 1 RO, 2 RW1C, 3 W1P,
  // 4 doorbell, 5 group header) with result res (0 reached, 1 read zero or write ignored,
  // 2 PSLVERR).
  function void sample_grp(int cls, int res);
    gp_class  = cls;
    gp_result = res;
    cg_grp.sample();
  endfunction

  function void sample_reassign(bit refused);
    gp_reassign = int'(refused);
    cg_grp_map.sample();
  endfunction
endclass
