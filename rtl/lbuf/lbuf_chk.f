rtl/lbuf/ut_lbuf_free_chk.sv
rtl/lbuf/ut_lbuf_pool_chk.sv
rtl/lbuf/ut_lbuf_slots_chk.sv
rtl/lbuf/ut_lbuf_banks_chk.sv
rtl/lbuf/ut_lbuf_pkt_chk.sv
rtl/lbuf/ut_lbuf_chk.sv
