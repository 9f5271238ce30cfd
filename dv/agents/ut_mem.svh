// ut_mem: the one sparse memory behind both AXI ports of the bench.
// A byte never written reads as pattern(address), a mix of every address bit, so a read
// shifted by a beat, a burst, 256 bytes or 4 KB returns other bytes. Written bytes are kept
// in an associative array. Keyhole FIFO windows (ut_fifo_win_t) map FIXED accesses of a
// word to the successive words of a backing range; the windows live here because the
// reference model computes keyhole data from the same backing ranges.
class ut_mem;
  local byte unsigned bytes[longint unsigned];
  ut_fifo_win_t       windows                 [$];

  // Fill pattern: a 64-bit mix (splitmix64 finalizer) of the address, low byte.
  static function byte unsigned pattern(longint unsigned addr);
    longint unsigned z;
    z = addr + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return z[7:0];
  endfunction

  function byte unsigned read_byte(longint unsigned addr);
    if (bytes.exists(addr)) return bytes[addr];
    return pattern(addr);
  endfunction

  function void write_byte(longint unsigned addr, byte unsigned value);
    bytes[addr] = value;
  endfunction

  function bit written(longint unsigned addr);
    return bytes.exists(addr);
  endfunction

  // Little-endian load and store of up to 8 bytes.
  function longint unsigned read_le(longint unsigned addr, int nbytes);
    longint unsigned v;
    v = 0;
    for (int i = nbytes - 1; i >= 0; i--) v = (v << 8) | 64'(read_byte(addr + 64'(i)));
    return v;
  endfunction

  function void write_le(longint unsigned addr, longint unsigned value, int nbytes);
    for (int i = 0; i < nbytes; i++) write_byte(addr + 64'(i), byte'(value >> (8 * i)));
  endfunction

  function void fill(longint unsigned addr, int nbytes, byte unsigned value);
    for (int i = 0; i < nbytes; i++) write_byte(addr + 64'(i), value);
  endfunction

  // Forget every written byte and reset the FIFO pointers (memory back to the pattern).
  function void clear();
    bytes.delete();
    foreach (windows[i]) begin
      windows[i].rd_ptr = 0;
      windows[i].wr_ptr = 0;
    end
  endfunction

  function int add_window(longint unsigned lo, longint unsigned hi, longint unsigned base,
                          longint unsigned size);
    ut_fifo_win_t w;
    w.lo     = lo;
    w.hi     = hi;
    w.base   = base;
    w.size   = size;
    w.rd_ptr = 0;
    w.wr_ptr = 0;
    windows.push_back(w);
    return windows.size() - 1;
  endfunction

  // Index of the window holding addr, or -1.
  function int find_window(longint unsigned addr);
    foreach (windows[i]) begin
      if (addr >= windows[i].lo && addr <= windows[i].hi) return i;
    end
    return -1;
  endfunction
endclass
