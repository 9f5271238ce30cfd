dv/unit/ut_clock_gate/tb_ut_clock_gate_case.sv
