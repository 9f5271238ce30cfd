dv/unit/ut_reg_slice/tb_ut_reg_slice_case.sv
