// ut_tests_signoff: the tests written for the mutants that survived the suite (the
// counters and the upper half of a register page, DRAIN racing a descriptor fetch).
`include "ut_test_regs_page_alias.svh"
`include "ut_test_regs_counters_apart.svh"
`include "ut_test_drain_fetch_race.svh"
