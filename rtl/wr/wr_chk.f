rtl/wr/ut_wr_align_chk.sv
rtl/wr/ut_wr_align_dp_chk.sv
rtl/wr/ut_wr_free_chk.sv
rtl/wr/ut_wr_buf_chk.sv
rtl/wr/ut_wr_issue_chk.sv
rtl/wr/ut_wr_btrack_chk.sv
rtl/wr/ut_wr_eng_chk.sv
