dv/unit/pack/tb_pack_pkg.sv
dv/unit/pack/tb_pack_lbuf.sv
dv/unit/pack/tb_pack_sink.sv
