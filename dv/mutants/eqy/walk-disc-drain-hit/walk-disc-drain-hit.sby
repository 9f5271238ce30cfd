[tasks]
lb_pdr

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f fv.f
prep -top ut_desc_fetch_walk_eqv

[file fv.f]
-D UT_CFG_LINK_BRINGUP
--top ut_desc_fetch_walk_eqv
ut_cfg_pkg.sv
ut_pkg.sv
ut_fetch_pkg.sv
ut_rr_arb.sv
ut_desc_fetch_arb.sv
ut_desc_fetch_walk.sv
ut_desc_fetch_walk_mut.sv
ut_desc_fetch_walk_eqv.sv

[files]
rtl/pkg/ut_cfg_pkg.sv
rtl/pkg/ut_pkg.sv
rtl/fetch/ut_fetch_pkg.sv
rtl/common/ut_rr_arb.sv
rtl/fetch/ut_desc_fetch_arb.sv
rtl/fetch/ut_desc_fetch_walk.sv
mut/ut_desc_fetch_walk_mut.sv
dv/mutants/eqy/walk-disc-drain-hit/ut_desc_fetch_walk_eqv.sv
