# Report of one flow run, run by the flow's "run" target (syn/syn.mk) and written to
# syn_<stage>.rpt in the run's reports folder.
# SYN_STAGE=synth: the synthesized netlist with ideal clocks and no wire parasitics; setup
#   at the slow corner (WC) on data pins only: recovery and removal checks are off, as the
#   reset nets are not buffered before placement.
# SYN_STAGE=route: the final layout with extracted parasitics and propagated clocks; setup
#   and hold at both corners, all checks on, router DRC count and unrouted nets. Exits with
#   an error on a negative slack, a DRC violation or an unrouted net.
# Both list the worst path of each distinct pair of start and end registers (bus bits
# merged): start, end, slack and logic depth (cells between the two), over every setup
# endpoint under 300 ps (or the 5,000 worst endpoints where fewer are under it).
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(SYN_STAGE)
# rows of the path list: 25, or SYN_PATH_ROWS from the environment
set path_rows [expr {[info exists ::env(SYN_PATH_ROWS)] ? $::env(SYN_PATH_ROWS) : 25}]
# slack under which every endpoint is searched (the page's listing limit), in ps
set list_slack 300.0
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  set sta_recovery_removal_checks_enabled 0
  set checks {{WC max}}
} else {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
  set checks {{WC max} {BC max} {WC min} {BC min}}
}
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

set failed 0
foreach check $checks {
  lassign $check scene delay
  set kind [expr {$delay eq "max" ? "setup" : "hold"}]
  # Every endpoint under list_slack, so that no pair of start and end under it is left
  # out; where there are fewer than 5,000 of them, the 5,000 worst endpoints of each group.
  # (setup only; hold lists the 5,000 worst endpoints of each group).
  set n_under 0
  if {$delay eq "max"} {
    set path_ends [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack \
      -slack_max $list_slack -group_path_count 1000000 -endpoint_path_count 1]
    set n_under [llength $path_ends]
  }
  if {$n_under < 5000} {
    set path_ends [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack \
      -group_path_count 5000 -endpoint_path_count 1]
  }
  if {[llength $path_ends] == 0} {
    out "$scene $kind: no constrained path"
    continue
  }
  # Rows first: a later search frees these path ends.
  set worst [get_property [lindex $path_ends 0] slack]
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
    foreach path_end [find_timing_paths -path_delay $delay -scenes $scene -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1] {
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
  report_checks -path_delay $delay -scenes $scene -format full_clock_expanded \
    -fields {fanout capacitance slew} -digits 1 >> $rpt_name
  set rpt [open $rpt_name a]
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
if {$stage eq "route" && $failed} {
  error "layout has violations (see $rpt_name)"
}
