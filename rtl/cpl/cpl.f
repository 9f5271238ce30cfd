rtl/cpl/ut_cpl_pkg.sv
rtl/cpl/ut_cpl_chan.sv
rtl/cpl/ut_cpl_writer.sv
rtl/cpl/ut_cpl_coal.sv
rtl/cpl/ut_cpl.sv
