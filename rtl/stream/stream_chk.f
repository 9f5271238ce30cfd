rtl/stream/ut_egress_chk.sv
rtl/stream/ut_ingress_chk.sv
