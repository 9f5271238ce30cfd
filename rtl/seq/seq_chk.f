rtl/seq/ut_seq_wr_agen_chk.sv
rtl/seq/ut_xfer_seq_chk.sv
