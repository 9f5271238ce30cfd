rtl/seq/ut_seq_pkg.sv
rtl/seq/ut_seq_burst.sv
rtl/seq/ut_seq_rd_agen.sv
rtl/seq/ut_seq_wr_agen.sv
rtl/seq/ut_xfer_seq.sv
