rtl/fetch/ut_desc_fetch.sv
