// ut_tests_cp: the test classes of memory-to-memory copy (MM2MM), directed, included by ut_dv_pkg.
