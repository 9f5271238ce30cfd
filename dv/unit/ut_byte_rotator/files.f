dv/unit/ut_byte_rotator/tb_ut_byte_rotator_case.sv
