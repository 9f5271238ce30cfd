// ut_tests_cov: the test classes written for coverage holes (write side, copy path, the
// register crossing and interrupt coalescing), included by ut_dv_pkg.
`include "ut_test_cov_wr_limits.svh"
`include "ut_test_cov_pool_lend.svh"
`include "ut_test_cov_wr_err.svh"
`include "ut_test_cov_s2mm_ends.svh"
`include "ut_test_cov_btrack.svh"
`include "ut_test_cov_apb_hold.svh"
`include "ut_test_cov_coal_hold.svh"
`include "ut_test_cov_msi_turn.svh"
`include "ut_test_cov_lat_wr.svh"
