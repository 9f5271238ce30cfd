+incdir+dv/agents
+incdir+dv/model
+incdir+dv/coverage
+incdir+dv/sb
+incdir+dv/tb
+incdir+dv/tests
dv/agents/ut_sys_if.sv
dv/agents/ut_apb_if.sv
dv/agents/ut_axi_if.sv
dv/agents/ut_axis_if.sv
dv/tb/ut_dv_pkg.sv
dv/tb/tb_top.sv
dv/assertions/ut_dv_axi_chk.sv
dv/assertions/ut_dv_axis_chk.sv
dv/assertions/ut_dv_apb_chk.sv
dv/assertions/ut_dv_cpl_chk.sv
dv/assertions/ut_dv_top_bind.sv
