dv/unit/ut_reset_sync/tb_ut_reset_sync_case.sv
