// ut_drain_flags: the channels the software layer is draining or aborting, from its DRAIN
// or ABORT write until the channel is started again (or a core reset). While a channel's
// flag is set, a TKEEP-zero TLAST beat of that channel may close its packet open on the
// egress stream (the null close of a drain); the egress sink and the bound stream checker
// read the flags. Static: there is one engine and one software layer per bench.
class ut_drain_flags;
  static bit draining[16];

  static function void set(int c);
    draining[c] = 1'b1;
  endfunction

  static function void clear(int c);
    draining[c] = 1'b0;
  endfunction

  static function void clear_all();
    foreach (draining[c]) draining[c] = 1'b0;
  endfunction

  static function bit is_draining(int c);
    return c >= 0 && c < 16 && draining[c];
  endfunction
endclass
