rtl/fill/ut_fill_gen_chk.sv
rtl/fill/ut_fill_merge_chk.sv
