rtl/fetch/ut_desc_fetch_walk_chk.sv
rtl/fetch/ut_desc_fetch_store_chk.sv
rtl/fetch/ut_desc_fetch_ctx_chk.sv
rtl/fetch/ut_desc_fetch_asm_chk.sv
rtl/fetch/ut_desc_fetch_chk.sv
rtl/fetch/ut_desc_fetch_arb_chk.sv
