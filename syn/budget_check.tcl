set top $::env(BUDGET_TOP)
set unit $::env(BUDGET_UNIT)
set wrapper $::env(BUDGET_WRAPPER)
set tops [list --top $top]
if { $wrapper ne "" } {
  lappend tops --top $wrapper
}

yosys read_slang -f rtl/glg_reduced.f {*}$::env(BUDGET_FILES) {*}$tops --keep-hierarchy
yosys proc
yosys opt_clean
yosys select -assert-min 1 "${unit}\$*"

# The lockstep copies are kept instances in the RTL, and the flop that faces a
# port can sit inside one of them. Only the unit stays kept, so that the check
# follows every net through such a boundary to its flop or logic.
yosys setattr -unset keep_hierarchy */a:keep_hierarchy
yosys setattr -mod -unset keep_hierarchy A:keep_hierarchy
yosys setattr -mod -set keep_hierarchy 1 "${unit}\$*"
if { $wrapper ne "" } {
  yosys design -save elaborated
}

# everything but the unit is flattened into the parent, so that each port of
# the unit meets the flops or logic that face it
yosys hierarchy -top $top
yosys flatten
yosys opt_clean

# the wrapper of a unit laid out through one maps its ports to the unit's
if { $wrapper ne "" } {
  yosys design -copy-from elaborated -as $wrapper $wrapper
}
yosys write_json $::env(BUDGET_JSON)
