rtl/sched/ut_sched_wrr.sv
rtl/sched/ut_sched.sv
