# Sizing of the synthesized link-bringup top level that keeps the layout units as hierarchy
# (make pnr-budgets, syn/syn.mk), before its timing for the port budgets (syn/budget.tcl).
# Synthesis maps each kept unit alone, blind to the loads and paths outside it (a unit
# output that drives many units keeps a small driver); the layout flow sizes and buffers
# each unit against its timing. This runs the same resizer on the assembled design, with
# the hierarchy kept: repair_design (slew, capacitance, fanout) and repair_timing (setup, to
# a slack of BUDGET_SETUP_MARGIN ps where it can, the headroom of the rule),
# at the slow corner, no placement (no wire parasitics), the SDC of ut_dma_top, recovery
# and removal checks on (the reset nets from the reset synchronizers to the units are
# budgeted as data nets are), and writes the sized netlist with its hierarchy.
# Environment: BUDGET_LIBS, BUDGET_LEFS, BUDGET_SET_RC, BUDGET_SDC, BUDGET_NETLIST,
# BUDGET_SIZED, BUDGET_SETUP_MARGIN.
foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
foreach lef $::env(BUDGET_LEFS) {
  read_lef $lef
}
read_verilog $::env(BUDGET_NETLIST)
link_design -hier ut_dma_top
# The SDC reads DESIGN_NAME to tell the top level from a unit.
set ::env(DESIGN_NAME) ut_dma_top
read_sdc $::env(BUDGET_SDC)
source $::env(BUDGET_SET_RC)
set sta_recovery_removal_checks_enabled 1
puts "budget sizing: before"
report_wns
report_tns
repair_design
repair_timing -setup -setup_margin $::env(BUDGET_SETUP_MARGIN)
puts "budget sizing: after"
report_wns
report_tns
write_verilog $::env(BUDGET_SIZED)
