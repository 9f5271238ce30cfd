rtl/rd/ut_rd_eng.sv
