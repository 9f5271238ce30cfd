rtl/common/ut_axi_wlen_chk.sv
rtl/common/ut_fifo_chk.sv
rtl/common/ut_reg_slice_chk.sv
rtl/common/ut_rr_arb_chk.sv
rtl/common/ut_cdc_handshake_chk.sv
rtl/common/ut_ram_1p_chk.sv
rtl/common/ut_ram_1r1w_chk.sv
rtl/common/ut_byte_rotator_chk.sv
