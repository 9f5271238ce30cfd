// ut_tests_rv: the test classes of the read-side review items, included by ut_dv_pkg.
