# Timing constraints of ut_dma_top. Units: the library's (picoseconds on asap7).
# Core clock 500 MHz, APB clock 100 MHz. Input and output delays on every port.
set core_period 2000
set apb_period  10000

create_clock -name clk  -period $core_period [get_ports clk]
create_clock -name pclk -period $apb_period  [get_ports pclk]

# The only crossing is the pulse-and-acknowledge handshake synchronizer: its toggles pass
# two-flop synchronizers and its request and response buses are held stable from before the
# toggle until after the acknowledge, so no path between the clocks is timed.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]

# Port delays: 30 % of the period on both sides for the core ports, the APB ports likewise.
set core_in  [remove_from_collection [all_inputs] [get_ports {clk pclk rst_n presetn psel penable paddr* pwrite pwdata* pstrb* pprot*}]]
set core_out [remove_from_collection [all_outputs] [get_ports {prdata* pready pslverr}]]
set_input_delay  [expr 0.3 * $core_period] -clock clk  $core_in
set_output_delay [expr 0.3 * $core_period] -clock clk  $core_out
set_input_delay  [expr 0.3 * $apb_period]  -clock pclk [get_ports {psel penable paddr* pwrite pwdata* pstrb* pprot*}]
set_output_delay [expr 0.3 * $apb_period]  -clock pclk [get_ports {prdata* pready pslverr}]

# Resets are asynchronous and synchronized inside (ut_reset_sync): their assertion is not
# timed against either clock.
set_false_path -from [get_ports {rst_n presetn}]
