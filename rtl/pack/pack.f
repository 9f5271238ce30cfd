rtl/pack/ut_pack_pkg.sv
rtl/pack/ut_pack_outq.sv
rtl/pack/ut_pack_merge.sv
rtl/pack/ut_pack_issue.sv
rtl/pack/ut_pack.sv
