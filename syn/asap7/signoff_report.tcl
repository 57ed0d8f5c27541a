# Routed timing at every corner, unrouted nets and router DRC count.
# Environment: STA_ODB, STA_SPEF, STA_SDC, STA_DRC, STA_LOG, STA_OUT, and the
# flow's own variables (run through the flow's run target).

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(STA_ODB)
read_sdc $::env(STA_SDC)
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]

if {[file exists $::env(STA_SPEF)]} {
  read_spef $::env(STA_SPEF)
  set parasitics extracted
} else {
  estimate_parasitics -placement
  set parasitics placement
}

set out $::env(STA_OUT)
set summary [open $out.summary.txt w]
puts $summary "design [current_design]"
puts $summary "parasitics $parasitics"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold_tns [total_negative_slack -min -corner $corner]
  puts $summary [format "corner %s setup_ps %.1f setup_tns_ps %.1f hold_ps %.1f hold_tns_ps %.1f" \
    $corner $setup $setup_tns $hold $hold_tns]
  report_checks -path_delay max -corner $corner -group_path_count 3 \
    -fields {slew cap fanout} -digits 1 > $out.setup_$corner.txt
  report_checks -path_delay min -corner $corner -group_path_count 3 \
    -fields {slew cap fanout} -digits 1 > $out.hold_$corner.txt
}
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out.drv.txt

# UNROUTED NETS
# A signal net with more than one pin and no wire was never routed.
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "signal_nets $signal_nets"
puts $summary "unrouted_nets $unrouted"

# ROUTER DRC
# The detailed router writes every violation it leaves as one marker.
set drc_count 0
if {[file exists $::env(STA_DRC)]} {
  set drc [open $::env(STA_DRC) r]
  while {[gets $drc line] >= 0} {
    if {[regexp {^\s*violation type:} $line]} {
      incr drc_count
    }
  }
  close $drc
  puts $summary "route_drc $drc_count"
} else {
  puts $summary "route_drc no_report"
}

# SIZE
set std_cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE"} {
    incr std_cells
  }
}
puts $summary "std_cells $std_cells"
puts $summary "macros $macros"
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
puts $summary [format "die_um %.1f %.1f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $summary [format "core_area_um2 %.1f" [expr {double([[$block getCoreArea] area]) / $dbu / $dbu}]]
close $summary
