# Timing constraints of ut_dma_top. The same file constrains a unit synthesized as its own
# top: each clock, port group and exception applies where its ports exist.
# Units: the library's (picoseconds on asap7). Core clock 500 MHz, APB clock 100 MHz.
# The flow reads the core period for its mapper from the first line that sets clk_period.
set clk_period  2000
set apb_period  10000
# Share of the period that the logic outside the block takes on either side of a port.
set io_fraction 0.3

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

# Resets are asynchronous and synchronized inside (ut_reset_sync): their assertion is not
# timed against either clock. The deassertion is timed from the synchronizer's last flop.
set reset_ports [get_ports -quiet {rst_n presetn}]
if {[llength $reset_ports]} {
  set_false_path -from $reset_ports
}
