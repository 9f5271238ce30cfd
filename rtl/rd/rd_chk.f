rtl/rd/ut_rd_eng_chk.sv
