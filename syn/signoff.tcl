source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc

set report [open $::env(REPORTS_DIR)/signoff.rpt w]
set failures {}

# slack is taken only from extracted parasitics
set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  read_spef $spef
} else {
  puts $report "parasitics missing"
  lappend failures "no extracted parasitics"
  source $::env(PLATFORM_DIR)/setRC.tcl
  estimate_parasitics -placement
}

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
  # every line must belong to a violation entry, so a format change
  # fails the check instead of hiding violations
  set drc 0
  set unknown 0
  set f [open $drc_file r]
  foreach line [split [read $f] "\n"] {
    if { [regexp {^\s*violation type:} $line] } {
      incr drc
    } elseif { ![regexp {^\s*$|^\s*(srcs:|bbox|congestion information:|layer|comment)} $line] } {
      incr unknown
    }
  }
  close $f
  puts $report "router drc violations: $drc"
  if { $drc != 0 } {
    lappend failures "router drc"
  }
  if { $unknown != 0 } {
    puts $report "router drc report: $unknown lines not understood"
    lappend failures "unparsed drc report"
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
