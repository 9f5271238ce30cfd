// ut_tests_fix: the test classes of the release fixes, included by ut_dv_pkg.
`include "ut_test_drain_first_beat.svh"
`include "ut_test_desc_rd_err_resume.svh"
`include "ut_test_drain_chain_break.svh"
`include "ut_test_wr_lat_ahead_s2mm.svh"
`include "ut_test_perf_egress_phases.svh"
`include "ut_test_reset_idle_random.svh"
