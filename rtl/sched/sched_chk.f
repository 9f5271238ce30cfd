rtl/sched/ut_sched_chk.sv
