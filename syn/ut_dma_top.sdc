# Timing constraints of ut_dma_top. The same file constrains a unit synthesized as its own
# top: each clock, port group and exception applies where its ports exist.
# Units: the library's (picoseconds on asap7). Core clock 500 MHz, APB clock 100 MHz.
# The flow reads the core period for its mapper from the first line that sets clk_period.
set clk_period  2000
set apb_period  10000
# Share of the period that the logic outside the block takes on either side of a top-level
# port of ut_dma_top (the block's environment).
set io_fraction 0.3
# Hold budget (ps): the earliest change of a signal after the clock edge, the same on both
# sides of every port: at a top-level port of ut_dma_top after the clock's edge at the
# port, at a unit's port after the clock's arrival at the unit's flops (the reference pin
# below). Minimum input delay hold_time, minimum output delay -hold_time.
set hold_time 0

set has_clk  [llength [get_ports -quiet clk]]
set has_pclk [llength [get_ports -quiet pclk]]
if {$has_clk} {
  create_clock -name clk -period $clk_period [get_ports clk]
}
if {$has_pclk} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
}

# The one crossing is the request-and-acknowledge handshake of the register port
# (ut_cdc_handshake in ut_regs). No clock group is declared: a path between the clocks is
# either into a synchronizer flop (a false path) or bounded (a maximum delay).
# - Levels: the request, acknowledge, ready, alive and link levels enter the first flop of a
#   two-flop synchronizer (ut_sync_bit, register sync_q); the other domain's reset, and the
#   link level as a reset, enter the asynchronous reset of both flops of a reset
#   synchronizer (ut_reset_sync, a ut_sync_bit). Such a flop samples a level of the other
#   clock at any phase and may go metastable; the flop after it gives it a cycle of its own
#   clock to resolve. False paths (setup, hold, recovery and removal) from the other clock
#   into the synchronizer flops of each clock only; paths from their own clock stay timed.
# - Buses: each bus is loaded on the same source edge that toggles its level (the request
#   bus on pclk with the request level, the response bus on clk with the acknowledge level),
#   and is captured two destination edges after the edge at which the first synchronizer
#   flop takes the level: the request bus through the register bank's address decode into
#   the bank's stage-1 registers, the response bus into the APB read data and PSLVERR
#   registers. A bus path thus has two destination periods, plus the level's own delay,
#   from its source edge. Bound: one destination period from the source flop's clock pin to
#   the destination flop, its setup time included, clock latency left out (set_max_delay
#   -ignore_clock_latency; OpenSTA has no -datapath_only). The other period is the margin
#   for the skew between the two clock trees and for a first synchronizer flop that
#   resolves a sample taken in its setup window to the new level.
# - Hold between the clocks: the request bus changes only at a transfer's start and the
#   response bus only at its acknowledge, and a transfer starts only once the one before
#   has returned to zero through the synchronizers both ways: each bus is stable for
#   more than two destination cycles after every capture. False paths for hold only.
if {$has_clk && $has_pclk} {
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk]
  set_max_delay $apb_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
  foreach {from to} {pclk clk clk pclk} {
    set sync_cells {}
    foreach cell [all_registers -cells -clock $to] {
      if {[string match {*sync_q\[*} [get_full_name $cell]]} {
        lappend sync_cells $cell
      }
    }
    if {[llength $sync_cells]} {
      set_false_path -from [get_clocks $from] -to $sync_cells
    }
  }
}

# Port delays on every port but the clocks: the APB ports (and the APB reset) against pclk,
# all others against clk.
set apb_names {presetn psel penable paddr pwrite pwdata pstrb pprot prdata pready pslverr}
set core_in  {}
set core_out {}
set apb_in   {}
set apb_out  {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $apb_names [regsub {\[.*} [get_name $port] {}]] >= 0} {
    lappend apb_in $port
  } else {
    lappend core_in $port
  }
}
foreach port [all_outputs] {
  if {[lsearch -exact $apb_names [regsub {\[.*} [get_name $port] {}]] >= 0} {
    lappend apb_out $port
  } else {
    lappend core_out $port
  }
}
# Port delays. ut_dma_top: io_fraction of its domain's period on each top-level port. A
# unit laid out or synthesized as its own top: the port budget rule of the synthesis page.
# SYN_PORT_BUDGETS names the table (written by scripts/pnr_budget.py, make pnr-budgets)
# that gives each port bit of a unit (the flow's DESIGN_NICKNAME: module and parameters)
# its time t as a fraction of its clock's period: the input delay is t, the output delay
# the period less t, for setup. For hold, an input may change hold_time after the clock
# edge at the unit's pin and an output must not change before it (minimum input delay
# hold_time, minimum output delay -hold_time). A unit missing from the table, or a port
# bit that its entry lacks, is an error. A configuration without a table (chiplet-io) gives a unit
# io_fraction on every port, budgets that do not add up across a boundary (not a layout
# figure; make synth prints that it used them).
proc port_delays {ports clock period} {
  # The delays count from the clock's arrival at a flop of the unit (its clock pin, the
  # first by name among the flops of the clock): the other side of a boundary is a flop of
  # another unit, whose clock the top level's clock tree would bring at the same time.
  set ref {}
  foreach pin [all_registers -clock $clock -clock_pins] {
    lappend ref [get_full_name $pin]
  }
  if {[llength $ref] == 0} {
    error "port budgets: no flop of $clock in $::unit_name for the reference pin"
  }
  set ref_pin [get_pins [lindex [lsort $ref] 0]]
  foreach port $ports {
    set name [get_name $port]
    if {![dict exists $::port_time $name]} {
      error "port budgets: no entry for port $name of $::unit_name"
    }
    set t [dict get $::port_time $name]
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max [expr {$t * $period}] -reference_pin $ref_pin $port
      set_input_delay -min $::hold_time -reference_pin $ref_pin $port
    } else {
      set_output_delay -max [expr {(1.0 - $t) * $period}] -reference_pin $ref_pin $port
      set_output_delay -min [expr {-$::hold_time}] -reference_pin $ref_pin $port
    }
  }
}
set unit_name [expr {[info exists ::env(DESIGN_NICKNAME)] ? $::env(DESIGN_NICKNAME) : \
  $::env(DESIGN_NAME)}]
set use_table [expr {$::env(DESIGN_NAME) ne "ut_dma_top" && \
  [info exists ::env(SYN_PORT_BUDGETS)] && $::env(SYN_PORT_BUDGETS) ne ""}]
if {!$use_table} {
  if {$::env(DESIGN_NAME) ne "ut_dma_top"} {
    puts "port budgets: no table for $unit_name, io_fraction on every port (not additive)"
  }
  if {$has_clk && [llength $core_in]} {
    set_input_delay -max [expr {$io_fraction * $clk_period}] -clock clk $core_in
    set_input_delay -min $hold_time -clock clk $core_in
  }
  if {$has_clk && [llength $core_out]} {
    set_output_delay -max [expr {$io_fraction * $clk_period}] -clock clk $core_out
    set_output_delay -min [expr {-$hold_time}] -clock clk $core_out
  }
  if {$has_pclk && [llength $apb_in]} {
    set_input_delay -max [expr {$io_fraction * $apb_period}] -clock pclk $apb_in
    set_input_delay -min $hold_time -clock pclk $apb_in
  }
  if {$has_pclk && [llength $apb_out]} {
    set_output_delay -max [expr {$io_fraction * $apb_period}] -clock pclk $apb_out
    set_output_delay -min [expr {-$hold_time}] -clock pclk $apb_out
  }
} else {
  if {![file exists $::env(SYN_PORT_BUDGETS)]} {
    error "port budgets: no table $::env(SYN_PORT_BUDGETS)"
  }
  source $::env(SYN_PORT_BUDGETS)
  if {![dict exists $port_budgets $unit_name]} {
    error "port budgets: unit $unit_name is not in $::env(SYN_PORT_BUDGETS)"
  }
  set port_time [dict get $port_budgets $unit_name]
  if {$has_clk} {
    port_delays [concat $core_in $core_out] clk $clk_period
  } elseif {[llength $core_in] || [llength $core_out]} {
    error "port budgets: core ports without clk in $unit_name"
  }
  if {$has_pclk} {
    port_delays [concat $apb_in $apb_out] pclk $apb_period
  } elseif {[llength $apb_in] || [llength $apb_out]} {
    error "port budgets: APB ports without pclk in $unit_name"
  }
}

# Resets. rst_n and presetn of ut_dma_top are asynchronous inputs whose only loads are the
# asynchronous resets of their reset synchronizers (ut_reset_sync): the assertion is
# asynchronous to the clock by design, and the deassertion reaches the domain's flops only
# through the synchronizer, whose last flop drives the domain's reset and is timed to
# every reset flop of the domain (recovery and removal). False paths from these two ports,
# at the top level only. A unit's rst_n and presetn are the synchronizers' outputs: they
# are timed as inputs with the unit's port delays (above), recovery and removal included.
if {$::env(DESIGN_NAME) eq "ut_dma_top"} {
  set_false_path -from [get_ports {rst_n presetn}]
}
