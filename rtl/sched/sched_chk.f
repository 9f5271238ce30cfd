rtl/sched/ut_sched_chk.sv
rtl/sched/ut_sched_wrr_chk.sv
rtl/sched/ut_sched_wr_chk.sv
rtl/sched/ut_sched_rate_chk.sv
