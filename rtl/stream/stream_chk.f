rtl/stream/ut_egress_chk.sv
