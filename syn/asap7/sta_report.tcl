# Pre-placement timing of a synthesized netlist at the slow corner.
# Environment: STA_NETLIST, STA_TOP, STA_LIBS, STA_SDC, STA_OUT, and
# STA_BY_INSTANCE to list the worst paths into each top-level instance.

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Resets are not yet buffered before placement, so only data pins are timed.
set sta_recovery_removal_checks_enabled 0

set out $::env(STA_OUT)
set path_count 5
set slack_limit 0
if {[info exists ::env(STA_SLACK_MAX)]} {
  set slack_limit $::env(STA_SLACK_MAX)
}
set path_fields {fanout slew cap}

report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -fields $path_fields -digits 1 > $out.paths.txt
report_tns > $out.tns.txt
report_wns > $out.wns.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out.drv.txt

# FEEDTHROUGHS
set feedthrough_inputs [delete_from_list [all_inputs] [get_ports clk]]
report_checks -path_delay max -from $feedthrough_inputs -to [all_outputs] -group_path_count 1000 \
  -endpoint_path_count 1 -format end -digits 1 > $out.feedthrough.txt
set feedthrough_paths [find_timing_paths -path_delay max -from $feedthrough_inputs -to [all_outputs] \
  -group_path_count 1000 -endpoint_path_count 1]
set feedthrough_count [llength $feedthrough_paths]
if {$feedthrough_count > 0} {
  set feedthrough_line [format "feedthrough_outputs %d worst_slack_ps %.1f" $feedthrough_count \
    [get_property [lindex $feedthrough_paths 0] slack]]
} else {
  set feedthrough_line "feedthrough_outputs 0"
}

# PATH SUMMARY
proc instance_of {pin} {
  set cut [string last "/" $pin]
  if {$cut < 0} {
    return $pin
  }
  return [string range $pin 0 [expr {$cut - 1}]]
}

# Logic levels count every cell between the start and end points, buffers included.
proc summarize_paths {file_name} {
  set report [open $file_name r]
  set rows {}
  set start ""
  set end ""
  set instances {}
  set in_arrival 0
  while {[gets $report line] >= 0} {
    if {[regexp {^Startpoint: (\S+)} $line -> start]} {
      set instances {}
      set in_arrival 1
      continue
    }
    regexp {^Endpoint: (\S+)} $line -> end
    if {[regexp {data arrival time} $line]} {
      set in_arrival 0
      continue
    }
    if {$in_arrival && [regexp {[v^]\s+(\S+)\s+\((\S+)\)\s*$} $line -> pin cell]} {
      if {$cell ne "net" && $cell ne "in" && $cell ne "out"} {
        set inst [instance_of $pin]
        if {[lsearch -exact $instances $inst] < 0} {
          lappend instances $inst
        }
      }
    }
    if {[regexp {^\s*(-?[0-9.]+)\s+slack} $line -> slack]} {
      set levels [llength $instances]
      foreach point [list $start $end] {
        if {[lsearch -exact $instances [instance_of $point]] >= 0} {
          incr levels -1
        }
      }
      lappend rows [list $slack $levels $start $end]
    }
  }
  close $report
  return $rows
}

# FAILING ENDPOINTS
report_checks -path_delay max -group_path_count 200000 -endpoint_path_count 1 \
  -slack_max $slack_limit -format end -digits 1 > $out.ends.txt
set ends [open $out.ends.txt r]
set failing_count 0
while {[gets $ends line] >= 0} {
  if {[regexp {^\S+\s+\(\S+\)\s+-?[0-9.]+\s+-?[0-9.]+\s+-?[0-9.]+} $line]} {
    incr failing_count
  }
}
close $ends

set summary [open $out.summary.txt w]
puts $summary "design $::env(STA_TOP)"
puts $summary "worst_slack_ps [format %.1f [worst_slack -max]]"
puts $summary "tns_ps [format %.1f [total_negative_slack -max]]"
puts $summary "failing_endpoints $failing_count"
puts $summary $feedthrough_line
puts $summary "slack_ps levels startpoint endpoint"
foreach row [summarize_paths $out.paths.txt] {
  puts $summary [join $row " "]
}
close $summary

# WORST PATHS PER INSTANCE
proc report_by_instance {out path_count path_fields} {
  set ends [open $out.ends.txt r]
  set per_instance [dict create]
  set failing [dict create]
  while {[gets $ends line] >= 0} {
    if {![regexp {^(\S+)\s+\(\S+\)\s+-?[0-9.]+\s+-?[0-9.]+\s+(-?[0-9.]+)} $line -> pin slack]} {
      continue
    }
    set cut [string first "/" $pin]
    set owner [expr {$cut < 0 ? "(ports)" : [string range $pin 0 [expr {$cut - 1}]]}]
    dict incr failing $owner
    if {[dict exists $per_instance $owner] && [llength [dict get $per_instance $owner]] >= $path_count} {
      continue
    }
    dict lappend per_instance $owner $pin
  }
  close $ends

  set summary [open $out.by_instance.txt w]
  puts $summary "instance failing_endpoints slack_ps levels startpoint endpoint"
  dict for {owner pins} $per_instance {
    set file_name $out.paths_[string map {/ _} $owner].txt
    file delete $file_name
    foreach pin $pins {
      if {[string first "/" $pin] < 0} {
        set point [get_ports $pin]
      } else {
        # Brackets in an instance name are literal, in the pin name they index a bus.
        set cut [string last "/" $pin]
        set inst [string map {[ \\[ ] \\]} [string range $pin 0 [expr {$cut - 1}]]]
        set point [get_pins $inst/[string range $pin [expr {$cut + 1}] end]]
      }
      report_checks -path_delay max -to $point -fields $path_fields -digits 1 >> $file_name
    }
    foreach row [summarize_paths $file_name] {
      puts $summary "$owner [dict get $failing $owner] [join $row " "]"
    }
  }
  close $summary
}

if {[info exists ::env(STA_BY_INSTANCE)]} {
  report_by_instance $out $path_count $path_fields
}
