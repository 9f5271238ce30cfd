[tasks]
lb_pdr          lb pdr
lb_kind         lb kind
cio_kind        cio kind
lb_cover        lb cover deep
cio_cover       cio cover shallow

[options]
pdr:   mode prove
kind:  mode prove
kind:  depth 3
cover: mode cover
deep:  depth 40
shallow: depth 8

[engines]
pdr:   abc pdr
kind:  smtbmc yices
cover: smtbmc yices

[script]
read_slang -f fv.f
prep -top ut_sched_fv

[file fv.f]
lb: -D UT_CFG_LINK_BRINGUP
kind: -D UT_FV_INDUCTION
shallow: -D UT_FV_COVER_SHALLOW
--top ut_sched_fv
ut_cfg_pkg.sv
ut_pkg.sv
ut_rr_arb.sv
ut_sched_wrr.sv
ut_sched_arb.sv
ut_sched.sv
ut_sched_fv.sv

[files]
rtl/pkg/ut_cfg_pkg.sv
rtl/pkg/ut_pkg.sv
rtl/common/ut_rr_arb.sv
rtl/sched/ut_sched_wrr.sv
rtl/sched/ut_sched_arb.sv
rtl/sched/ut_sched.sv
dv/formal/ut_sched/ut_sched_fv.sv
