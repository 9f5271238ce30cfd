rtl/pkg/ut_cfg_pkg.sv
rtl/pkg/ut_pkg.sv
rtl/pkg/ut_reg_pkg.sv
