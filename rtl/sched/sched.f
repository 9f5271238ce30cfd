rtl/sched/ut_sched_wrr.sv
rtl/sched/ut_sched_arb.sv
rtl/sched/ut_sched.sv
rtl/sched/ut_sched_wr.sv
rtl/sched/ut_sched_rate.sv
