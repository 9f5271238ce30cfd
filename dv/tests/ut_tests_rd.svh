// ut_tests_rd: the test classes of the read side's control, error, reset and performance
// cases, included by ut_dv_pkg.
