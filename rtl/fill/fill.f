rtl/fill/ut_fill_gen.sv
rtl/fill/ut_fill_merge.sv
