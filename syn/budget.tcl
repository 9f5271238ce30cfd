# Boundary times of the laid-out blocks of link-bringup, for the port budgets (make
# pnr-budgets, syn/syn.mk). OpenSTA on the synthesized top level that keeps the blocks as
# hierarchy: slow corner (WC), ideal clocks, no wire parasitics, the SDC of ut_dma_top.
# Every arc of a net from its driver to a load in another block (or outside all blocks)
# is given the wire reserve of the rule (BUDGET_WIRE_PS), so that the times on both sides
# of a boundary differ by that reserve. Writes one line per block pin bit:
#   <block> <port bit> <in|out> <kind> <arrival ps> <required ps> <driver pin> <class>
# class, for an output pin of kind net or top_out: reg, comb or thru (below); else "-".
# kind: "net" (driver and loads in blocks or glue), "top_in" (driven by a top-level input
# port), "top_out" (its only loads outside the block are top-level output ports), "const"
# (no driver), "open" (no load), "feed" (the pin's net has no driver or no load inside the
# block, so it passes through it). An output pin: the latest arrival (of rise and fall) at
# its driver, and the earliest required time of its loads outside the block, less the wire
# reserve. An input pin: the latest arrival and the earliest required time at the block's
# loads (the reserve is in their arrival). A pin that the timer leaves without a time is
# written with "-" in its place.
# Environment: BUDGET_NETLIST, BUDGET_LIBS, BUDGET_SDC, BUDGET_BLOCKS (instance paths,
# hierarchy separated by "/"), BUDGET_WIRE_PS, BUDGET_OUT.
foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BUDGET_NETLIST)
link_design ut_dma_top
# The SDC reads DESIGN_NAME to tell the top level from a unit.
set ::env(DESIGN_NAME) ut_dma_top
read_sdc $::env(BUDGET_SDC)
set sta_recovery_removal_checks_enabled 1
set wire $::env(BUDGET_WIRE_PS)
set blocks $::env(BUDGET_BLOCKS)

# Block of a leaf pin or port: the longest block path that prefixes its instance name,
# "glue" inside ut_dma_top but in no block, "top" for a top-level port.
proc block_of {pin} {
  if {[get_property $pin is_port]} {
    return top
  }
  set name [get_full_name $pin]
  set best ""
  foreach b $::blocks {
    if {[string first "$b/" $name] == 0 && [string length $b] > [string length $best]} {
      set best $b
    }
  }
  return [expr {$best eq "" ? "glue" : $best}]
}

# Leaf driver and leaf loads of the net behind a hierarchical pin.
proc net_pins {hpin} {
  set net [get_nets -quiet -of_objects $hpin]
  if {[llength $net] == 0} {
    return [list {} {}]
  }
  return [net_pins_of_net $net]
}
proc net_pins_of_net {net} {
  set drivers {}
  set loads {}
  set it [$net connected_pin_iterator]
  while {[$it has_next]} {
    set p [$it next]
    if {[get_property $p is_hierarchical]} {
      continue
    }
    set dir [get_property $p direction]
    if {[get_property $p is_port]} {
      set is_driver [expr {$dir eq "input"}]
    } else {
      set is_driver [expr {$dir eq "output"}]
    }
    if {$is_driver} {
      lappend drivers $p
    } else {
      lappend loads $p
    }
  }
  $it finish
  return [list $drivers $loads]
}

# Wire reserve on every driver-to-load arc that crosses a block boundary.
set annotated 0
foreach b $blocks {
  foreach hpin [get_pins -quiet $b/*] {
    lassign [net_pins $hpin] drivers loads
    foreach d $drivers {
      if {[get_property $d is_port]} {
        continue
      }
      set db [block_of $d]
      foreach l $loads {
        if {[get_property $l is_port]} {
          continue
        }
        if {$wire > 0 && [block_of $l] ne $db &&
            ![info exists done([get_full_name $d],[get_full_name $l])]} {
          set done([get_full_name $d],[get_full_name $l]) 1
          set_assigned_delay -net -max -from $d -to $l $wire
          incr annotated
        }
      }
    }
  }
}
puts "budget: $annotated boundary arcs with a wire reserve of $wire ps"

# Latest arrival and earliest required time (max paths) over rise and fall at a pin.
proc window {pin} {
  set arr {}
  set req {}
  foreach tr {rise fall} {
    set a [get_property $pin arrival_max_$tr]
    set s [get_property $pin slack_max_$tr]
    if {[string is double -strict $a] && abs($a) < 1e20} {
      lappend arr $a
      if {[string is double -strict $s] && abs($s) < 1e20} {
        lappend req [expr {$a + $s}]
      }
    }
  }
  set a [expr {[llength $arr] ? [tcl::mathfunc::max {*}$arr] : "-"}]
  set r [expr {[llength $req] ? [tcl::mathfunc::min {*}$req] : "-"}]
  return [list $a $r]
}

# Driver class of an output pin: "reg" when a flop drives it straight (through buffers and
# inverters only), "thru" when a path from outside the block reaches it (a path from a
# block input to a block output), "comb" otherwise (logic between the block's own flops
# and the pin).
foreach p [all_registers -output_pins] {
  set reg_out([get_full_name $p]) 1
}
proc driver_class {drv b} {
  set p $drv
  for {set i 0} {$i < 16} {incr i} {
    if {[info exists ::reg_out([get_full_name $p])]} {
      return reg
    }
    set cell [get_cells -of_objects $p]
    set lib [get_name [get_lib_cells -of_objects $cell]]
    if {![regexp {^(BUF|INV|HB)} $lib]} {
      break
    }
    set ins [get_pins -of_objects $cell -filter "direction == input"]
    if {[llength $ins] != 1} {
      break
    }
    lassign [net_pins_of_net [get_nets -of_objects [lindex $ins 0]]] drivers loads
    if {[llength $drivers] != 1 || [get_property [lindex $drivers 0] is_port]} {
      break
    }
    set p [lindex $drivers 0]
  }
  foreach s [get_fanin -to $drv -startpoints_only -flat] {
    if {[block_of $s] ne $b} {
      return thru
    }
  }
  return comb
}

set out [open $::env(BUDGET_OUT) w]
set lines 0
foreach b $blocks {
  foreach hpin [get_pins -quiet $b/*] {
    set port [string range [get_full_name $hpin] [expr {[string length $b] + 1}] end]
    set dir [get_property $hpin direction]
    lassign [net_pins $hpin] drivers loads
    set inside {}
    set outside {}
    foreach l $loads {
      if {[block_of $l] eq $b} {
        lappend inside $l
      } else {
        lappend outside $l
      }
    }
    set arr "-"
    set req "-"
    if {$dir eq "output"} {
      if {[llength $drivers] == 0} {
        set kind const
      } elseif {[block_of [lindex $drivers 0]] ne $b} {
        set kind feed
      } elseif {[llength $outside] == 0} {
        set kind open
      } else {
        set kind net
        set only_ports 1
        foreach l $outside {
          if {![get_property $l is_port]} {
            set only_ports 0
          }
        }
        if {$only_ports} {
          set kind top_out
        }
        # Arrival at the driver; required: the earliest of the outside loads, less the
        # wire reserve of the arc to each (none to a top-level port).
        lassign [window [lindex $drivers 0]] arr unused
        set reqs {}
        foreach l $outside {
          lassign [window $l] a r
          if {$r ne "-"} {
            lappend reqs [expr {[get_property $l is_port] ? $r : $r - $wire}]
          }
        }
        if {[llength $reqs]} {
          set req [tcl::mathfunc::min {*}$reqs]
        }
      }
      set d out
    } else {
      if {[llength $drivers] == 0} {
        set kind const
      } elseif {[block_of [lindex $drivers 0]] eq $b} {
        set kind feed
      } elseif {[llength $inside] == 0} {
        set kind open
      } else {
        set kind [expr {[get_property [lindex $drivers 0] is_port] ? "top_in" : "net"}]
        set arrs {}
        set reqs {}
        foreach l $inside {
          lassign [window $l] a r
          if {$a ne "-"} {
            lappend arrs $a
          }
          if {$r ne "-"} {
            lappend reqs $r
          }
        }
        if {[llength $arrs]} {
          set arr [tcl::mathfunc::max {*}$arrs]
        }
        if {[llength $reqs]} {
          set req [tcl::mathfunc::min {*}$reqs]
        }
      }
      set d in
    }
    set drv [expr {[llength $drivers] ? [get_full_name [lindex $drivers 0]] : "-"}]
    set class -
    if {$d eq "out" && ($kind eq "net" || $kind eq "top_out")} {
      set class [driver_class [lindex $drivers 0] $b]
    }
    puts $out "$b $port $d $kind $arr $req $drv $class"
    incr lines
  }
}
close $out
puts "budget: $lines block pin bits written to $::env(BUDGET_OUT)"
