rtl/sched/ut_sched.sv
