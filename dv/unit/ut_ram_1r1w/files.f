dv/unit/ut_ram_1r1w/tb_ut_ram_1r1w_case.sv
