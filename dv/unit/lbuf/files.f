dv/unit/lbuf/tb_lbuf_pkg.sv
dv/unit/lbuf/tb_lbuf_axi_slave.sv
dv/unit/lbuf/tb_lbuf_seq.sv
dv/unit/lbuf/tb_lbuf_cons.sv
dv/unit/lbuf/tb_lbuf_mon.sv
