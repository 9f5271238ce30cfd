rtl/ctl/ut_chan_ctl_chk.sv
