source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  source $::env(PLATFORM_DIR)/setRC.tcl
  estimate_parasitics -placement
}

set report [open $::env(REPORTS_DIR)/signoff.rpt w]
set failures {}

# nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted nets: $unrouted"
if { $unrouted != 0 } {
  lappend failures "unrouted nets"
}

# router drc count from the last detailed route iteration
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_file] } {
  set f [open $drc_file r]
  set drc [regexp -all -line {^\s*violation type:} [read $f]]
  close $f
  puts $report "router drc violations: $drc"
  if { $drc != 0 } {
    lappend failures "router drc"
  }
} else {
  puts $report "router drc report missing"
  lappend failures "no router drc report"
}

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -scene $corner]
  set hold [sta::worst_slack -min -scene $corner]
  puts $report [format "corner %s: worst setup slack %.1f ps, worst hold slack %.1f ps" \
    $corner $setup $hold]
  if { $setup < 0 } {
    lappend failures "setup at $corner"
  }
  if { $hold < 0 } {
    lappend failures "hold at $corner"
  }
}

if { [llength $failures] == 0 } {
  puts $report "result: pass"
} else {
  puts $report "result: fail ([join $failures {, }])"
}
close $report

set f [open $::env(REPORTS_DIR)/signoff.rpt r]
puts [read $f]
close $f
if { [llength $failures] != 0 } {
  exit 1
}
