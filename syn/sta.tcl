# OpenSTA before placement: slow corner, ideal clocks, no wire parasitics
foreach lib $::env(PPN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PPN_NETLIST)
link_design ppn_top
read_sdc $::env(PPN_SDC)

set reports $::env(PPN_REPORTS)

# Resets have no buffer tree before placement, so their ports and the recovery and
# removal checks are left out here and timed after placement.
set_false_path -from [get_ports {rst_noc_n aresetn*}]
set sta_recovery_removal_checks_enabled 0

# constraints and their coverage
report_clock_properties > $reports/clocks.rpt
set out [open $reports/check_setup.rpt w]
puts $out "check_setup -verbose: unclocked registers, unconstrained endpoints, loops"
close $out
check_setup -verbose >> $reports/check_setup.rpt

# worst setup slack per clock
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_property $clock name]
}
set out [open $reports/clock_slack.rpt w]
puts $out [format "%-10s %12s %10s %s" clock slack_ps failing "worst endpoint"]
foreach clock [lsort -dictionary $clocks] {
  # read each path before the next search, which frees it
  set worst [find_timing_paths -path_delay max -path_group $clock -group_path_count 1]
  if {[llength $worst] == 0} {
    puts $out [format "%-10s %12s %10s %s" $clock none 0 -]
    continue
  }
  set path [lindex $worst 0]
  set slack [get_property $path slack]
  set endpoint [get_full_name [get_property $path endpoint]]
  set failing [llength [find_timing_paths -path_delay max -path_group $clock -slack_max 0 \
                          -group_path_count 1000000 -endpoint_path_count 1]]
  puts $out [format "%-10s %12.1f %10d %s" $clock $slack $failing $endpoint]
}
close $out

# Distinct worst paths by kind. The copies of one path in every tile, bus bit and tile clock
# count as one, and the worst copy of each is reported in full.
proc generic {name} {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub -all {aclk_[0-9]+} $name {aclk_*} name
  regsub {\$_[A-Z0-9]+_/} $name {/} name
  return $name
}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set launch [all_registers -clock_pins]
set capture [all_registers -data_pins]
set kinds [list reg_reg $launch $capture 20000 12 \
             in_reg $inputs $capture 2000 4 \
             reg_out $launch $outputs 2000 4 \
             in_out $inputs $outputs 200 4]
foreach {kind from to scan full} $kinds {
  # read each path before the next search, which frees it
  set ends [find_timing_paths -path_delay max -from $from -to $to -group_path_count $scan \
              -endpoint_path_count 1 -sort_by_slack]
  array unset first
  array unset copies
  set keys {}
  foreach end $ends {
    set clock [get_name [get_property $end endpoint_clock]]
    set start [get_full_name [get_property $end startpoint]]
    set stop [get_full_name [get_property $end endpoint]]
    set key [list [generic $clock] [generic $start] [generic $stop]]
    if {[info exists first($key)]} {
      incr copies($key)
    } else {
      lappend keys $key
      set first($key) [list $end [get_property $end slack] $clock $start $stop]
      set copies($key) 1
    }
  }
  set out [open $reports/distinct_$kind.txt w]
  puts $out "slack_ps copies clock startpoint endpoint, of [llength $ends] endpoints searched"
  foreach key $keys {
    lassign $first($key) end slack clock start stop
    puts $out [format "%.1f %d %s %s %s" $slack $copies($key) $clock $start $stop]
  }
  close $out
  sta::redirect_file_begin $reports/paths_$kind.rpt
  foreach key [lrange $keys 0 [expr {$full - 1}]] {
    sta::report_path_end [lindex $first($key) 0]
  }
  sta::redirect_file_end
}

report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack \
  -format end > $reports/endpoints.rpt
report_tns -max > $reports/tns.rpt
report_wns -max >> $reports/tns.rpt

# cells, area and macros; hierarchical instances have no library cell
array set instances {}
foreach inst [get_cells -hierarchical *] {
  set ref [get_property $inst ref_name]
  if {[info exists instances($ref)]} {
    incr instances($ref)
  } else {
    set instances($ref) 1
  }
}
set cells 0
set area 0.0
set lines {}
foreach ref [lsort [array names instances]] {
  set lib_cell [lindex [get_lib_cells -quiet */$ref] 0]
  if {$lib_cell eq ""} {
    continue
  }
  incr cells $instances($ref)
  set area [expr {$area + $instances($ref) * [get_property $lib_cell area]}]
  lappend lines "cell $ref $instances($ref)"
}
set out [open $reports/cells.rpt w]
puts $out "cells $cells"
puts $out [format "area_um2 %.1f" $area]
puts $out [join $lines "\n"]
close $out

puts "ppn sta complete"
