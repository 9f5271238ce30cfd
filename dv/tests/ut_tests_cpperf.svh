// ut_tests_cpperf: the test classes of copy performance, mixed three-direction traffic and
// the required cases with copy traffic, included by ut_dv_pkg.
`include "ut_test_perf_copy_mon.svh"
`include "ut_test_perf_copy_base.svh"
`include "ut_test_perf_copy.svh"
`include "ut_test_perf_copy_stall.svh"
`include "ut_test_perf_copy_egress.svh"
`include "ut_test_lat_class_both.svh"
`include "ut_test_mixed3_random.svh"
`include "ut_test_req_halt_gather_cp.svh"
`include "ut_test_req_drain_early_err_cp.svh"
`include "ut_test_req_rderr_halt_cp.svh"
`include "ut_test_req_abort_lat_cp.svh"
`include "ut_test_req_sink_stall_cp.svh"
