rtl/cpl/ut_cpl.sv
