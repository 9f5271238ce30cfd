dv/unit/ut_fifo/tb_ut_fifo_case.sv
