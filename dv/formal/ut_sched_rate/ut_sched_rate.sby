[tasks]
lb_kind         lb kind
cio_kind        cio kind
lb_win_bmc      lb bmc win
lb_cover        lb cover
cio_cover       cio cover

[options]
kind:  mode prove
kind:  depth 6
cover: mode cover
bmc:   mode bmc
bmc:   depth 10
cover: depth 24

[engines]
kind:  smtbmc yices
cover: smtbmc yices
bmc:   smtbmc yices

[script]
read_slang -f fv.f
prep -top ut_sched_rate_fv

[file fv.f]
lb: -D UT_CFG_LINK_BRINGUP
kind: -D UT_FV_INDUCTION
win: -D UT_FV_WINDOW
--top ut_sched_rate_fv
ut_cfg_pkg.sv
ut_pkg.sv
ut_sched_rate.sv
ut_sched_rate_fv.sv

[files]
rtl/pkg/ut_cfg_pkg.sv
rtl/pkg/ut_pkg.sv
rtl/sched/ut_sched_rate.sv
dv/formal/ut_sched_rate/ut_sched_rate_fv.sv
