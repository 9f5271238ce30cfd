rtl/pack/ut_pack.sv
