// ut_tests_cpperf: the test classes of copy performance, mixed three-direction traffic and the required cases with copy traffic, included by ut_dv_pkg.
