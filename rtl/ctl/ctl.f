rtl/ctl/ut_chan_ctl.sv
