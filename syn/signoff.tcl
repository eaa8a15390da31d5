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

# min and max port delays of the final constraints. A delay given without
# -min or -max is written that way only when both are equal, so it counts
# as neither.
set port_delays [dict create]
set sdc_unknown 0
set f [open $::env(RESULTS_DIR)/6_final.sdc r]
foreach line [split [read $f] "\n"] {
  if { ![regexp {^set_(input|output)_delay\s} $line] } {
    continue
  }
  if { ![regexp {\[get_ports \{([^\}]*)\}\]\s*$} $line -> patterns] } {
    incr sdc_unknown
    continue
  }
  set kinds {}
  foreach kind {min max} {
    if { [regexp "\\s-$kind\\s" $line] } {
      lappend kinds $kind
    }
  }
  foreach pattern $patterns {
    set ports [get_ports -quiet $pattern]
    if { [llength $ports] == 0 } {
      incr sdc_unknown
    }
    foreach port $ports {
      dict lappend port_delays [get_full_name $port] {*}$kinds
    }
  }
}
close $f

set ports_checked 0
set ports_missing 0
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  incr ports_checked
  set kinds {}
  if { [dict exists $port_delays [get_full_name $port]] } {
    set kinds [dict get $port_delays [get_full_name $port]]
  }
  if { "min" ni $kinds || "max" ni $kinds } {
    incr ports_missing
    if { $ports_missing <= 10 } {
      puts $report "port [get_full_name $port]: no separate min and max delay"
    }
  }
}
puts $report "ports without separate min and max delays: $ports_missing of $ports_checked"
if { $ports_checked == 0 || $ports_missing != 0 } {
  lappend failures "port delays"
}
if { $sdc_unknown != 0 } {
  puts $report "final sdc: $sdc_unknown port delays not understood"
  lappend failures "unparsed port delays"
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
