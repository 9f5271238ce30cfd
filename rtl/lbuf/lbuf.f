rtl/lbuf/ut_lbuf.sv
