rtl/seq/ut_xfer_seq.sv
