rtl/pack/ut_pack_outq_chk.sv
rtl/pack/ut_pack_merge_chk.sv
rtl/pack/ut_pack_issue_chk.sv
rtl/pack/ut_pack_chk.sv
