[tasks]
lb_pdr          lb pdr
cio_kind        cio kind nofair
lb_cover        lb cover
cio_cover       cio cover

[options]
pdr:   mode prove
kind:  mode prove
kind:  depth 3
cover: mode cover
cover: depth 40

[engines]
pdr:   abc pdr
kind:  smtbmc yices
cover: smtbmc yices

[script]
read_slang -f fv.f
prep -top ut_sched_wr_fv

[file fv.f]
lb: -D UT_CFG_LINK_BRINGUP
kind: -D UT_FV_INDUCTION
nofair: -D UT_FV_NO_FAIR
--top ut_sched_wr_fv
ut_cfg_pkg.sv
ut_pkg.sv
ut_rr_arb.sv
ut_sched_wrr.sv
ut_sched_arb.sv
ut_sched_wr.sv
ut_sched_wr_fv.sv

[files]
rtl/pkg/ut_cfg_pkg.sv
rtl/pkg/ut_pkg.sv
rtl/common/ut_rr_arb.sv
rtl/sched/ut_sched_wrr.sv
rtl/sched/ut_sched_arb.sv
rtl/sched/ut_sched_wr.sv
dv/formal/ut_sched_wr/ut_sched_wr_fv.sv
