[tasks]
lb_pdr

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f fv.f
prep -top ut_lbuf_pool_fv

[file fv.f]
-D UT_CFG_LINK_BRINGUP
--top ut_lbuf_pool_fv
ut_cfg_pkg.sv
ut_pkg.sv
ut_lbuf_pkg.sv
ut_rr_arb.sv
ut_sched_wrr.sv
ut_sched_arb.sv
ut_sched.sv
ut_lbuf_pool.sv
ut_lbuf_pool_mut.sv
ut_lbuf_pool_fv.sv
ut_lbuf_pool_eqv.sv

[files]
rtl/pkg/ut_cfg_pkg.sv
rtl/pkg/ut_pkg.sv
rtl/lbuf/ut_lbuf_pkg.sv
rtl/common/ut_rr_arb.sv
rtl/sched/ut_sched_wrr.sv
rtl/sched/ut_sched_arb.sv
rtl/sched/ut_sched.sv
rtl/lbuf/ut_lbuf_pool.sv
mut/ut_lbuf_pool_mut.sv
dv/formal/ut_lbuf_pool/ut_lbuf_pool_fv.sv
dv/mutants/eqy/pool-eg-lend-ignored/ut_lbuf_pool_eqv.sv
