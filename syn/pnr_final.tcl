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
