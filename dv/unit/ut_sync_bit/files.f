dv/unit/ut_sync_bit/tb_ut_sync_bit_case.sv
