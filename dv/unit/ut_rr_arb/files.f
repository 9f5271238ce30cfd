dv/unit/ut_rr_arb/tb_ut_rr_arb_case.sv
