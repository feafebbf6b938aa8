# run by the flow after detailed routing: hold repair on extracted parasitics

# Clock-tree synthesis balances a RAM's clock branch against estimated wires, and the
# routed register tree can come out faster, so hold is repaired again on the routed
# design. Untouched nets keep their extracted parasitics, and the nets the repair
# changes are timed on global-route estimates until they are routed again, so the
# repair aims 5 ps above zero to leave room for their routed wires.
set margin 5
set block [ord::get_db_block]

# extracted parasitics
estimate_parasitics -global_routing
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
set spef $::env(RESULTS_DIR)/5_2_route_hold.spef
write_spef $spef
read_spef $spef
file delete $spef
report_worst_slack -min -digits 1

# hold repair
foreach inst [$block getInsts] {
  set before([$inst getName]) [list [$inst getLocation] [[$inst getMaster] getName]]
}
repair_timing -hold -hold_margin $margin -verbose
set repaired 0
foreach inst [$block getInsts] {
  set name [$inst getName]
  if {![info exists before($name)] || [lindex $before($name) 1] ne [[$inst getMaster] getName]} {
    set repaired 1
    break
  }
}

# Old wires no longer meet the pins of a moved or resized cell, so every net of a new,
# moved or resized cell loses its wires and is routed again.
if {$repaired} {
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental

  set nets {}
  foreach inst [$block getInsts] {
    set name [$inst getName]
    set now [list [$inst getLocation] [[$inst getMaster] getName]]
    if {[info exists before($name)] && $before($name) eq $now} {
      continue
    }
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if {$net ne "NULL" && ![$net isSpecial]} {
        dict set nets [$net getName] $net
      }
    }
  }
  puts "route hold: [dict size $nets] nets to route again"
  dict for {name net} $nets {
    set wire [$net getWire]
    if {$wire ne "NULL"} {
      odb::dbWire_destroy $wire
    }
  }
  detailed_route {*}$::all_args
} else {
  puts "route hold: no change"
}
