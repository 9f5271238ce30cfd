# Timing constraints of ut_dma_top. The same file constrains a unit synthesized as its own
# top: each clock, port group and exception applies where its ports exist.
# Units: the library's (picoseconds on asap7). Core clock 500 MHz, APB clock 100 MHz.
# The flow reads the core period for its mapper from the first line that sets clk_period.
set clk_period  2000
set apb_period  10000
# Share of the period that the logic outside the block takes on either side of a top-level
# port of ut_dma_top (the block's environment).
set io_fraction 0.3
# Hold budget of a unit port (ps): the earliest change of a signal between units after the
# clock's arrival at the flops (the reference pin below), the same on both sides of every
# boundary.
set hold_time 0

set has_clk  [llength [get_ports -quiet clk]]
set has_pclk [llength [get_ports -quiet pclk]]
if {$has_clk} {
  create_clock -name clk -period $clk_period [get_ports clk]
}
if {$has_pclk} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
}

# The only crossing is the pulse-and-acknowledge handshake synchronizer: its toggles pass
# two-flop synchronizers and its request and response buses are held stable from before the
# toggle until after the acknowledge, so no path between the clocks is timed.
if {$has_clk && $has_pclk} {
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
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
    set_input_delay [expr {$io_fraction * $clk_period}] -clock clk $core_in
  }
  if {$has_clk && [llength $core_out]} {
    set_output_delay [expr {$io_fraction * $clk_period}] -clock clk $core_out
  }
  if {$has_pclk && [llength $apb_in]} {
    set_input_delay [expr {$io_fraction * $apb_period}] -clock pclk $apb_in
  }
  if {$has_pclk && [llength $apb_out]} {
    set_output_delay [expr {$io_fraction * $apb_period}] -clock pclk $apb_out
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

# Resets are asynchronous and synchronized inside (ut_reset_sync): their assertion is not
# timed against either clock. The deassertion is timed from the synchronizer's last flop.
set reset_ports [get_ports -quiet {rst_n presetn}]
if {[llength $reset_ports]} {
  set_false_path -from $reset_ports
}
