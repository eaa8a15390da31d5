source $::env(SCRIPTS_DIR)/util.tcl
# the report is of the slow corner, and the fast corner would double the search
set ::env(CORNERS) WC
source $::env(SCRIPTS_DIR)/read_liberty.tcl
# OpenSTA hashes the tag of a path from an input port without its input delay,
# so the tags of every input port fall into one hash bucket and the first
# timing update grows with the product of the input ports and their fan-out.
# The crossbar has tens of thousands of input ports, and more threads only
# wait on the tag table lock, so the search runs on one thread.
set_thread_count 1
read_db $::env(RESULTS_DIR)/1_synth.odb
# constraints from the source, so they can change without a new synthesis
read_sdc $::env(SDC_FILE)

# the synthesized netlist has no buffer trees yet, so time only data
# pins, and leave the reset fan-out to the layout flow
set_false_path -from [get_ports -quiet rst_n]

set reports $::env(REPORTS_DIR)
report_tns -digits 1 > $reports/synth_timing_summary.rpt
report_wns -digits 1 >> $reports/synth_timing_summary.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/synth_worst_paths.rpt

# sort the registers and macros into units, then report each unit alone
source $::env(GLG_UNITS_TCL)
set members [dict create]
foreach reg [all_registers -cells] {
  # a netlist with kept modules names its instances with / between levels
  set name [string map {/ .} [get_full_name $reg]]
  foreach entry $units {
    lassign $entry unit include exclude
    if { [regexp $include $name] && ![regexp $exclude $name] } {
      dict lappend members $unit $reg
      break
    }
  }
}
dict lappend members $top {*}[all_outputs]

set unit_dir $reports/units
file mkdir $unit_dir
dict for {unit cells} $members {
  report_checks -path_delay max -to $cells -group_path_count 40 -endpoint_path_count 1 \
    -format json > $unit_dir/paths_$unit.json
  set failing [find_timing_paths -path_delay max -to $cells -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
  set f [open $unit_dir/failing_$unit.txt w]
  puts $f "[llength $failing] [llength $cells]"
  foreach path $failing {
    puts $f [format "%s %s %s" [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
  close $f
}
