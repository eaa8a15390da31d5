# Every flop with a synchronous reset from rst_n gets its reset as a standard cell at the D
# input, after its hold and next-state logic. ABC cannot fold a cell it does not map into the
# hold logic, where forms such as q & (~q | ~load) are 0 in reset but stay x in a simulation
# that starts from x.
opt_expr
opt_clean
opt_dff -nodffe

# a reset is rst_n low, alone or combined with other conditions by inverters, ands and ors
set reset_cone {w:rst_n %co*:+$not,$logic_not,$and,$logic_and,$reduce_and,$or,$logic_or,$reduce_or,$reduce_bool[A,B,Y]:+$sdff,$sdffe,$sdffce[SRST]}
set reset_flops [tee -q -s result.string select -list {*}$reset_cone t:\$sdff* %i]
puts "reset_gate: [llength $reset_flops] flop cells reset from rst_n"
techmap -map [file dirname [info script]]/reset_gate_map.v {*}$reset_cone t:\$sdff* %i
