dv/unit/ut_cdc_handshake/tb_ut_cdc_handshake_case.sv
