// ut_tests_wr: the test classes of the write side (S2MM), included by ut_dv_pkg.
