// ut_tests_fix: the test classes of the release fixes, included by ut_dv_pkg.
`include "ut_test_perf_egress_phases.svh"
