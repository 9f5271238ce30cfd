rtl/lbuf/ut_lbuf_pkg.sv
rtl/lbuf/ut_lbuf_free.sv
rtl/lbuf/ut_lbuf_pool.sv
rtl/lbuf/ut_lbuf_slots.sv
rtl/lbuf/ut_lbuf_banks.sv
rtl/lbuf/ut_lbuf_pkt.sv
rtl/lbuf/ut_lbuf.sv
