rtl/stream/ut_egress.sv
rtl/stream/ut_ingress.sv
