# run by the flow after its final report: slack per corner and unrouted nets
set out [open $::env(REPORTS_DIR)/6_ppn_layout.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 \
                 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $out "$check $corner none"
      continue
    }
    set path [lindex $paths 0]
    puts $out [format "%s %s %.1f %s %s" $check $corner [get_property $path slack] \
                 [get_full_name [get_property $path startpoint]] \
                 [get_full_name [get_property $path endpoint]]]
  }
}

# Ports without a constrained path. A port whose setup slack is infinite is timed
# against no clock that reaches the other end of its paths, as with a virtual clock in
# an asynchronous group. Hold-free ports are those of a hold false path. A port that
# connects to no cell, or only to a tie cell, carries no path and is listed apart, also
# because OpenSTA gives an unconnected input a finite slack.
proc port_use {port} {
  if {[get_property $port direction] eq "input"} {
    set pins [get_fanout -from $port -flat -levels 1]
  } else {
    set pins [get_fanin -to $port -flat -levels 1]
  }
  set use unconnected
  foreach pin $pins {
    if {[get_full_name $pin] eq [get_full_name $port]} {
      continue
    }
    # another port, wired straight through, has no cell and get_cells fails on it
    if {[catch {get_cells -of_objects $pin} cell] || $cell eq ""} {
      return used
    }
    if {![string match TIE* [get_property $cell ref_name]]} {
      return used
    }
    set use constant
  }
  return $use
}

set ports 0
set unused {}
set setup_free {}
set hold_free {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  incr ports
  set use [port_use $port]
  if {$use ne "used"} {
    lappend unused "$use [get_full_name $port]"
    continue
  }
  if {[get_property $port slack_max] eq "INF"} {
    lappend setup_free [get_full_name $port]
  }
  if {[get_property $port slack_min] eq "INF"} {
    lappend hold_free [get_full_name $port]
  }
}
puts $out "ports $ports setup_free [llength $setup_free] hold_free [llength $hold_free]\
  unused [llength $unused]"
foreach port $setup_free {
  puts $out "free setup $port"
}
foreach port $hold_free {
  puts $out "free hold $port"
}
foreach line $unused {
  puts $out "unused $line"
}

# a signal net with two or more pins and no wire is unrouted
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets $nets"
puts $out "unrouted $unrouted"
close $out

# Arrival spread at the first stage of each Gray-pointer synchronizer, from the latest
# late arrival to the earliest early arrival over the pointer's bits. A first-stage flop
# is one whose data starts on the other clock. The arrivals must include the launch
# clock's tree, which the crossing exceptions leave out, so those are removed once the
# slack above is written.
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
foreach launch $clock_names {
  foreach capture $clock_names {
    if {$launch ne $capture} {
      unset_path_exceptions -from [get_clocks $launch] -to [get_clocks $capture]
    }
  }
}

proc worst_path {pin corner delay} {
  return [lindex [find_timing_paths -corner $corner -to $pin -path_delay $delay \
                    -unconstrained] 0]
}

proc path_arrival {path} {
  return [get_property [lindex [get_property $path points] end] arrival]
}

set out [open $::env(REPORTS_DIR)/6_ppn_layout.rpt a]
set syncs {}
foreach pin [all_registers -data_pins] {
  if {[regexp {^(.*_[rw]ptr_sync)\.} [get_full_name $pin] -> sync]} {
    dict lappend syncs $sync $pin
  }
}
foreach corner $::env(CORNERS) {
  dict for {sync pins} $syncs {
    set late {}
    set early {}
    foreach pin $pins {
      set path [worst_path $pin $corner max]
      if {$path eq ""} {
        continue
      }
      set start [get_property $path startpoint_clock]
      set end [get_property $path endpoint_clock]
      if {$start eq "NULL" || $end eq "NULL" || [get_name $start] eq [get_name $end]} {
        continue
      }
      lappend late [path_arrival $path]
      lappend early [path_arrival [worst_path $pin $corner min]]
    }
    if {[llength $late] == 0} {
      puts $out "skew $corner $sync none 0"
      continue
    }
    set spread [expr {[tcl::mathfunc::max {*}$late] - [tcl::mathfunc::min {*}$early]}]
    puts $out [format "skew %s %s %.1f %d" $corner $sync $spread [llength $late]]
  }
}
close $out
