// ut_tests_rate: the test classes of the rate regulators' own smoke check, included by
// ut_dv_pkg.
`include "ut_test_rate_smoke.svh"
`include "ut_test_rate_smoke_wr.svh"
