rtl/fetch/ut_fetch_pkg.sv
rtl/fetch/ut_desc_fetch_arb.sv
rtl/fetch/ut_desc_bytes.sv
rtl/fetch/ut_desc_extent.sv
rtl/fetch/ut_desc_fetch_ctx.sv
rtl/fetch/ut_desc_fetch_asm.sv
rtl/fetch/ut_desc_fetch_walk.sv
rtl/fetch/ut_desc_fetch_store.sv
rtl/fetch/ut_desc_fetch.sv
