rtl/seq/ut_xfer_seq_chk.sv
