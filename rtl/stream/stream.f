rtl/stream/ut_egress.sv
