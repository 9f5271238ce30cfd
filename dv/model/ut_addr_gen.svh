// ut_addr_gen: the address arithmetic of the specification, written independently of the
// sequencer: byte k of a descriptor side is at addr + p*Z_STRIDE + r*Y_STRIDE + offset with
// row r = k div X_LEN inside plane p (rows in order, planes in order); a keyhole side uses
// its word address for every beat and packs from lane 0. Also the 3-D extent (lowest and
// highest byte, signed strides) of the range check, and the words a side reads in order.
class ut_addr_gen;
  // Start address of row r of plane p (signed arithmetic, may leave the address space).
  static function longint row_addr(longint unsigned base, int p, int r, int y_stride, int z_stride);
    return longint'(base) + longint'(p) * longint'(z_stride) + longint'(r) * longint'(y_stride);
  endfunction

  // Lowest and highest byte of the 3-D extent; a keyhole side covers its one word.
  static function void extent(longint unsigned base, longint unsigned x, int y, int z, int y_stride,
                              int z_stride, bit keyhole, int word_bytes, output longint lo,
                              output longint hi);
    longint zy;
    longint yy;
    if (keyhole) begin
      lo = longint'(base & ~(64'(word_bytes) - 1));
      hi = lo + longint'(word_bytes) - 1;
      return;
    end
    zy = 64'(z - 1) * 64'(z_stride);
    yy = 64'(y - 1) * 64'(y_stride);
    lo = longint'(base) + ((zy < 0) ? zy : 0) + ((yy < 0) ? yy : 0);
    hi = longint'(base) + ((zy > 0) ? zy : 0) + ((yy > 0) ? yy : 0) + longint'(x) - 1;
  endfunction

  // The extent leaves the address space of the configuration (ADDR_W bits).
  static function bit beyond_top(longint lo, longint hi, longint unsigned base);
    longint unsigned top;
    top = (64'h1 << ut_cfg_pkg::ADDR_W) - 1;
    if ((base >> ut_cfg_pkg::ADDR_W) != 0) return 1'b1;
    if (lo < 0 || hi < 0) return 1'b1;
    return longint'(top) < hi;
  endfunction

  // Word addresses an INCR side reads, in order (each row from its first to its last word).
  static function void row_words(ut_desc d, int word_bytes, ref longint unsigned words[$]);
    longint          start;
    longint unsigned w;
    longint unsigned last;
    words.delete();
    for (int p = 0; p < int'(d.z_count); p++) begin
      for (int r = 0; r < int'(d.y_count); r++) begin
        start = row_addr(d.src_addr, p, r, d.src_y_stride, d.src_z_stride);
        w     = 64'(start) & ~(64'(word_bytes) - 1);
        last  = (64'(start) + 64'(d.x_len) - 1) & ~(64'(word_bytes) - 1);
        while (1) begin
          words.push_back(w);
          if (w == last) break;
          w += 64'(word_bytes);
        end
      end
    end
  endfunction
endclass
