set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]
set worst_paths 20

# routing
set block [ord::get_db_block]
set nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $signoff "routing"
puts $signoff "nets $nets"
puts $signoff "unrouted [llength $unrouted]"
puts $signoff "routed [expr {[design_is_routed] ? "yes" : "no"}]"
foreach name [lrange $unrouted 0 $worst_paths] {
  puts $signoff "unrouted net $name"
}

# timing by corner
puts $signoff "timing"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
      -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
    set worst [worst_slack -$delay -corner $corner]
    puts $signoff [format "corner %s %s worst %.1f failing %d" $corner $check $worst [llength $ends]]
    foreach end [lrange $ends 0 [expr {$worst_paths - 1}]] {
      puts $signoff [format "path %s %s %.1f %s %s" $corner $check [get_property $end slack] \
        [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
    }
  }
}
puts $signoff "end"
close $signoff
