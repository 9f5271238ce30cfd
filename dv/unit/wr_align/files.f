dv/unit/wr_align/tb_wr_align_pkg.sv
dv/unit/wr_align/tb_wr_align_seq.sv
dv/unit/wr_align/tb_wr_align_buf.sv
dv/unit/wr_align/tb_wr_align_src.sv
