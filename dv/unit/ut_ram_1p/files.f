dv/unit/ut_ram_1p/tb_ut_ram_1p_case.sv
