# Report of one flow run, run by the flow's "run" target (syn/syn.mk) and written to
# syn_<stage>.rpt in the run's reports folder.
# SYN_STAGE=synth: the synthesized netlist with ideal clocks and no wire parasitics; setup,
#   recovery and removal at the slow corner (WC). The reset nets are not buffered before
#   placement, so recovery and removal slack here is not a layout figure.
# SYN_STAGE=route: the final layout with extracted parasitics and propagated clocks; setup,
#   hold, recovery and removal at both corners, router DRC count and unrouted nets.
# Both list the worst path of each distinct pair of start and end registers (bus bits
# merged): start, end, slack and logic depth (cells between the two), over every setup
# endpoint under 300 ps (or the 5,000 worst endpoints where fewer are under it). Setup and
# hold lines count data checks only; recovery and removal (the timer's asynchronous path
# group: the release of an asynchronous reset against the flop's clock) have lines of
# their own.
# Constraint checks (both stages), each of which fails the run:
# - port hold budget: every input port but the clocks has a minimum input delay of
#   hold_time (syn/ut_dma_top.sdc) and every output port a minimum output delay of
#   -hold_time, as the timer holds them (its write_sdc of what it has read);
# - reset release: every asynchronous set or reset pin of a flop that is not a constant
#   has a recovery and a removal check at every corner, except the flops of the
#   synchronizers (ut_sync_bit, register sync_q), whose reset may come from the other
#   domain or a top-level reset port;
# - crossing: for each pair of clocks, every flop input of the one clock in the fanout of
#   the other clock's flops, other than a synchronizer flop's, has a timed path from the
#   other clock bounded by a maximum delay of at most one period of its own clock.
# The run exits with an error on a failed constraint check and, after routing, on a
# negative slack, a DRC violation or an unrouted net.
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(SYN_STAGE)
# rows of the path list: 25, or SYN_PATH_ROWS from the environment
set path_rows [expr {[info exists ::env(SYN_PATH_ROWS)] ? $::env(SYN_PATH_ROWS) : 25}]
# slack under which every endpoint is searched (the page's listing limit), in ps
set list_slack 300.0
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  set scenes {WC}
  set checks {{WC max}}
} else {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
  set scenes {WC BC}
  set checks {{WC max} {BC max} {WC min} {BC min}}
}
# Recovery and removal checks on (the timer's default), at both stages.
set sta_recovery_removal_checks_enabled 1
set rpt_name $::env(REPORTS_DIR)/syn_$stage.rpt
set rpt [open $rpt_name w]
proc out {line} {
  puts $line
  puts $::rpt $line
}

# ---------------------------------------------------------------- cells and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
out "design $::env(DESIGN_NAME) ($::env(DESIGN_NICKNAME)), stage $stage"
out [format "cells %d (standard cells %d, macros %d), area %.1f um2 (no physical-only cells)" \
  [expr {$cells + $macros}] $cells $macros $area]

# ---------------------------------------------------------------- slack per corner
# Name of the register or port behind a pin, with bit indexes and cell suffixes removed.
proc base_name {pin} {
  set name [get_full_name $pin]
  if {![get_property $pin is_port]} {
    regsub {/[^/]*$} $name {} name
  }
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

# Number of cells on a path between its start and its end point.
proc logic_depth {path_end} {
  set outputs 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr outputs
    }
  }
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr outputs -1
  }
  return $outputs
}

# Path ends of a search that are data checks (setup, hold, output delays, path delays):
# recovery and removal have lines of their own.
proc data_ends {path_ends} {
  set ends {}
  foreach path_end $path_ends {
    if {[lsearch -exact {recovery removal} [$path_end check_role]] < 0} {
      lappend ends $path_end
    }
  }
  return $ends
}

# failed: a negative slack (fails the route stage); check_failed: a constraint check failed
# (fails either stage).
set failed 0
set check_failed 0
foreach check $checks {
  lassign $check scene delay
  set kind [expr {$delay eq "max" ? "setup" : "hold"}]
  # Every endpoint under list_slack, so that no pair of start and end under it is left
  # out; where there are fewer than 5,000 of them, the 5,000 worst endpoints of each group.
  # (setup only; hold lists the 5,000 worst endpoints of each group).
  set n_under 0
  if {$delay eq "max"} {
    set path_ends [data_ends [find_timing_paths -path_delay $delay -scenes $scene \
      -sort_by_slack -slack_max $list_slack -group_path_count 1000000 -endpoint_path_count 1]]
    set n_under [llength $path_ends]
  }
  if {$n_under < 5000} {
    set path_ends [data_ends [find_timing_paths -path_delay $delay -scenes $scene \
      -sort_by_slack -group_path_count 5000 -endpoint_path_count 1]]
  }
  if {[llength $path_ends] == 0} {
    out "$scene $kind: no constrained path"
    continue
  }
  # Rows first: a later search frees these path ends.
  set worst [get_property [lindex $path_ends 0] slack]
  set worst_pin [get_property [lindex $path_ends 0] endpoint]
  set rows {}
  set seen [dict create]
  foreach path_end $path_ends {
    set from [base_name [get_property $path_end startpoint]]
    set to [base_name [get_property $path_end endpoint]]
    if {[dict exists $seen "$from $to"]} {
      continue
    }
    dict set seen "$from $to" 1
    lappend rows [format "  %8.1f %5d  %s -> %s" [get_property $path_end slack] \
      [logic_depth $path_end] [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
    if {[llength $rows] >= $path_rows} {
      break
    }
  }
  set tns 0.0
  set violators 0
  if {$worst < 0} {
    set failed 1
    foreach path_end [data_ends [find_timing_paths -path_delay $delay -scenes $scene \
      -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]] {
      set tns [expr {$tns + [get_property $path_end slack]}]
      incr violators
    }
  }
  out [format "%s %s: worst slack %.1f ps, total negative slack %.1f ps, %d failing endpoints" \
    $scene $kind $worst $tns $violators]
  if {$delay eq "max"} {
    out [format "%s %s: %d endpoints under %.1f ps" $scene $kind $n_under $list_slack]
  }
  # Worst path of each distinct pair of start and end (bus bits and channels merged).
  out [format "  %8s %5s  %s" "slack" "depth" "start -> end"]
  foreach row $rows {
    out $row
  }
  puts $rpt "\nWorst $scene $kind path:"
  close $rpt
  report_checks -to $worst_pin -path_delay $delay -scenes $scene \
    -format full_clock_expanded -fields {fanout capacitance slew} -digits 1 >> $rpt_name
  set rpt [open $rpt_name a]
}

# ---------------------------------------------------------------- recovery and removal
# The release of each asynchronous set or reset against its flop's clock (the timer's
# asynchronous path group), at each corner of the stage. timed_async(<scene> <kind>) keeps
# the endpoints for the reset release check below.
foreach scene $scenes {
  foreach {delay kind} {max recovery min removal} {
    set path_ends [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack \
      -path_group asynchronous -group_path_count 1000000 -endpoint_path_count 1]
    set timed [dict create]
    set tns 0.0
    set violators 0
    foreach path_end $path_ends {
      dict set timed [get_full_name [get_property $path_end endpoint]] 1
      set slack [get_property $path_end slack]
      if {$slack < 0} {
        set tns [expr {$tns + $slack}]
        incr violators
      }
    }
    set timed_async([list $scene $kind]) $timed
    if {[llength $path_ends] == 0} {
      out "$scene $kind: no constrained path"
      continue
    }
    set worst [get_property [lindex $path_ends 0] slack]
    if {$worst < 0} {
      set failed 1
    }
    out [format "%s %s: worst slack %.1f ps, total negative slack %.1f ps, %d failing\
      endpoints, %d timed endpoints" $scene $kind $worst $tns $violators [dict size $timed]]
    puts $rpt "\nWorst $scene $kind path:"
    close $rpt
    report_checks -path_group asynchronous -path_delay $delay -scenes $scene \
      -format full_clock_expanded -fields {fanout capacitance slew} -digits 1 >> $rpt_name
    set rpt [open $rpt_name a]
  }
}

# ---------------------------------------------------------------- constraint checks
# A value set in the SDC that the flow read (SDC_FILE), for the checks' figures.
proc sdc_value {name} {
  set fd [open $::env(SDC_FILE) r]
  set text [read $fd]
  close $fd
  if {![regexp -line "^set $name\\s+(\\S+)\\s*$" $text -> value]} {
    error "no 'set $name' in $::env(SDC_FILE)"
  }
  return $value
}
proc ps {seconds} {
  return [sta::time_sta_ui $seconds]
}
# Flops of the synchronizers (ut_sync_bit's register sync_q).
proc is_sync_cell {name} {
  return [string match {*sync_q\[*} $name]
}
proc check_out {ok line} {
  out "[expr {$ok ? "pass" : "FAIL"}]: $line"
  if {!$ok} {
    set ::check_failed 1
  }
}
set check_scene [lindex $scenes 0]

# Port hold budget: the minimum input and output delay of every port but the clocks, as
# the timer holds them (its own write_sdc of the constraints it has read, one delay per
# port and bound: -min, -max, or neither for both), against hold_time of the SDC.
set hold_budget [sdc_value hold_time]
set dump [file join $::env(OBJECTS_DIR) syn_report_$stage.sdc]
write_sdc -no_timestamp $dump
set fd [open $dump r]
set text [string map [list "\\\n" " "] [read $fd]]
close $fd
file delete $dump
set min_delay [dict create]
foreach line [split $text "\n"] {
  if {[regexp {^set_(input|output)_delay\s+(-?[0-9.]+)\s+(.*)\[get_ports \{([^\}]*)\}\]\s*$} \
    $line -> dir value flags port]} {
    if {![regexp {(^|\s)-max(\s|$)} $flags]} {
      dict lappend min_delay $port $value
    }
  }
}
set bad {}
set in_delays {}
set out_delays {}
foreach {ports dir want} [list [all_inputs -no_clocks] input $hold_budget \
  [all_outputs] output [expr {-$hold_budget}]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {![dict exists $min_delay $name]} {
      lappend bad "$dir $name: no minimum delay"
      continue
    }
    foreach d [dict get $min_delay $name] {
      if {$dir eq "input"} {
        lappend in_delays $d
      } else {
        lappend out_delays $d
      }
      if {abs($d - $want) > 0.05} {
        lappend bad [format "%s %s: minimum delay %.1f ps" $dir $name $d]
      }
    }
  }
}
proc span {values} {
  if {[llength $values] == 0} {
    return "none"
  }
  return [format "%.1f to %.1f ps" [tcl::mathfunc::min {*}$values] \
    [tcl::mathfunc::max {*}$values]]
}
check_out [expr {[llength $bad] == 0 && [llength $in_delays] + [llength $out_delays] > 0}] \
  [format "port hold budget (hold_time %s ps): %d inputs, minimum input delay %s; %d\
  outputs, minimum output delay %s; %d ports off the budget" $hold_budget \
  [llength [all_inputs -no_clocks]] [span $in_delays] [llength [all_outputs]] \
  [span $out_delays] [llength $bad]]
foreach line [lrange $bad 0 9] {
  out "  $line"
}

# Reset release: every driven asynchronous pin of a flop outside the synchronizers has a
# recovery and a removal check at each corner.
set reset_pins {}
set n_sync 0
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] ne "X"} {
    continue
  }
  set name [get_full_name $pin]
  if {[is_sync_cell $name]} {
    incr n_sync
    continue
  }
  lappend reset_pins $name
}
foreach scene $scenes {
  foreach kind {recovery removal} {
    set timed $timed_async([list $scene $kind])
    set missing {}
    foreach name $reset_pins {
      if {![dict exists $timed $name]} {
        lappend missing $name
      }
    }
    check_out [expr {[llength $missing] == 0}] [format "reset release %s %s: %d of %d\
      asynchronous set and reset pins timed (%d synchronizer pins not required)" $scene \
      $kind [expr {[llength $reset_pins] - [llength $missing]}] [llength $reset_pins] $n_sync]
    foreach name [lrange $missing 0 9] {
      out "  untimed $name"
    }
  }
}

# Crossing: each flop input of one clock in the fanout of the other clock's flops (but a
# synchronizer's) has a timed path from the other clock, every one bounded by a maximum
# delay (a path delay exception) of at most one period of the capturing clock.
if {[llength [get_clocks -quiet clk]] && [llength [get_clocks -quiet pclk]]} {
  foreach {from to} {pclk clk clk pclk} {
    set period [get_property [get_clocks $to] period]
    set inputs [dict create]
    foreach pin [concat [all_registers -clock $to -data_pins] \
      [all_registers -clock $to -async_pins]] {
      set name [get_full_name $pin]
      if {![is_sync_cell $name]} {
        dict set inputs $name 1
      }
    }
    set crossing [dict create]
    set launch [all_registers -clock $from -output_pins]
    if {[llength $launch]} {
      foreach pin [get_fanout -from $launch -endpoints_only -flat] {
        set name [get_full_name $pin]
        if {[dict exists $inputs $name]} {
          dict set crossing $name 1
        }
      }
    }
    set bounded [dict create]
    set unbounded 0
    set worst {}
    foreach path_end [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] \
      -path_delay max -scenes $check_scene -sort_by_slack -group_path_count 1000000 \
      -endpoint_path_count 1] {
      if {![$path_end is_path_delay] || [ps [$path_end data_required_time]] > $period + 0.05} {
        incr unbounded
        continue
      }
      dict set bounded [get_full_name [get_property $path_end endpoint]] 1
      if {$worst eq ""} {
        set worst [get_property $path_end slack]
      }
    }
    set missing {}
    foreach name [dict keys $crossing] {
      if {![dict exists $bounded $name]} {
        lappend missing $name
      }
    }
    check_out [expr {[llength $missing] == 0 && $unbounded == 0}] [format "crossing %s to\
      %s: %d flop inputs in the fanout of %s flops (synchronizers left out), %d with a\
      path bounded by at most %.0f ps (worst slack %s), %d without, %d timed paths not\
      so bounded" $from $to [dict size $crossing] $from [dict size $bounded] $period \
      [expr {$worst eq "" ? "none" : [format "%.1f ps" $worst]}] [llength $missing] \
      $unbounded]
    foreach name [lrange $missing 0 9] {
      out "  unbounded $name"
    }
  }
}

# ---------------------------------------------------------------- routing
if {$stage eq "route"} {
  # The detailed router writes this file at its end, empty when it leaves no violation: a
  # missing file means the count is unknown, which fails.
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  set drc 0
  if {[file exists $drc_file]} {
    set fd [open $drc_file r]
    foreach line [split [read $fd] "\n"] {
      if {[string match "violation type:*" [string trim $line]]} {
        incr drc
      }
    }
    close $fd
    out "router DRC violations: $drc"
  } else {
    out "router DRC violations: unknown (no $drc_file)"
    set failed 1
  }
  set routed [design_is_routed -verbose]
  out "all nets routed: [expr {$routed ? "yes" : "no"}]"
  if {$drc > 0 || !$routed} {
    set failed 1
  }
}

close $rpt
puts "report: $rpt_name"
if {$check_failed} {
  error "constraint checks failed (see $rpt_name)"
}
if {$stage eq "route" && $failed} {
  error "layout has violations (see $rpt_name)"
}
