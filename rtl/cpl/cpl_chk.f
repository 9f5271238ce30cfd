rtl/cpl/ut_cpl_chan_chk.sv
rtl/cpl/ut_cpl_writer_chk.sv
rtl/cpl/ut_cpl_coal_chk.sv
rtl/cpl/ut_cpl_chk.sv
