set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]
set worst_paths 20

proc worst_path {args} {
  return [lindex [find_timing_paths {*}$args -group_path_count 1 -sort_by_slack] 0]
}

proc path_fields {end} {
  return [format "%.1f %s %s" [get_property $end slack] \
    [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
}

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
    set end [worst_path -path_delay $delay -corner $corner]
    if {$end ne ""} {
      puts $signoff "worst $corner $check [path_fields $end]"
    }
    foreach end [lrange $ends 0 [expr {$worst_paths - 1}]] {
      puts $signoff "path $corner $check [path_fields $end]"
    }
  }
}

# port budgets
puts $signoff "ports"
set inputs [all_inputs -no_clocks]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach {side through} [list input [list -from $inputs] output [list -to [all_outputs]]] {
      set end [worst_path {*}$through -path_delay $delay -corner $corner]
      if {$end ne ""} {
        puts $signoff "port $corner $check $side [path_fields $end]"
      }
    }
  }
}

# driving cell and load at the slow corner, which comes first
# An ideal driver would give the input port a slew of zero. The output port's
# own line in the net report carries the load that the constraints set.
set slow [lindex $::env(CORNERS) 0]
set port [get_property [worst_path -from $inputs -path_delay max -corner $slow] startpoint]
with_output_to_variable slews { report_slews -corner $slow $port }
with_output_to_variable net_report { report_net -corner $slow [get_nets -of_objects $port] }
if {[regexp {\^ [\d.]+:([\d.]+) v [\d.]+:([\d.]+)} $slews - rise fall]
    && [regexp {Number of loads: (\d+)} $net_report - loads]} {
  puts $signoff [format "driver %s %s slew %.1f loads %d" $slow [get_full_name $port] \
    [expr {max($rise, $fall)}] $loads]
}

set port [get_property [worst_path -to [all_outputs] -path_delay max -corner $slow] endpoint]
set name [get_full_name $port]
with_output_to_variable net_report { report_net -corner $slow [get_nets -of_objects $port] }
foreach line [split $net_report "\n"] {
  if {[lindex $line 0] eq $name && [lrange $line 1 3] eq {output port pin}} {
    set port_load [lindex [split [lindex $line 4] -] end]
  }
}
if {[info exists port_load]
    && [regexp {Total capacitance: (?:[\d.]+-)?([\d.]+)} $net_report - total]} {
  puts $signoff "load $slow $name port $port_load total $total"
}
puts $signoff "end"
close $signoff
