set clk_period 2500

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# the flops on the far side of every port hang off the same clock tree, so
# port delays are given against the clock at one flop of this block. Once the
# clock is propagated that is the real insertion delay at each corner, where a
# fixed virtual-clock latency suits one corner and breaks hold at the other.
# before the tree is built the clock is ideal and the reference is the edge
set io_flops {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { [string match DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
    lappend io_flops [get_full_name $pin]
  }
}
if { [llength $io_flops] > 0 } {
  set io_clock [list -clock clk -reference_pin [get_pins [lindex [lsort $io_flops] 0]]]
} else {
  set io_clock [list -clock clk]
}

# the axi managers, the register bus and the timing engine drive from a
# register through their own bus logic and the route to the block, so
# they keep 40% of the period and leave 60% to the block
set_input_delay -max [expr {$clk_period * 0.40}] {*}$io_clock [all_inputs -no_clocks]

# read data comes straight from a flop in the phy adapter beside the channel.
# only the channel pins are named, since the crossbar, cache and partition
# wrappers have other ports that begin with dram_
set_input_delay -max [expr {$clk_period * 0.25}] {*}$io_clock \
  [get_ports -quiet -filter "direction == input" {dram_rvalid dram_rdata* dram_rerr*}]

# mode and grant inputs of a unit laid out alone come straight from flops:
# the mode registers in glg_regs, the slot scheduler's grant and ownership
# registers, and the crossbar's grant pipe. The response of a port's read or
# write half comes from the output flops of the response crossbar.
set flop_ports [get_ports -quiet -filter "direction == input" \
  {part_cfg* part_prev* slots* port_cfg* frame_parity dram_enable* dram_timing* \
  scrub_interval* ecc_single_mask grant* owns_any* part_grant* part_owns* local_grant* \
  rsp rsp_valid}]
if { [llength $flop_ports] > 0 } {
  set_input_delay -max [expr {$clk_period * 0.10}] {*}$io_clock $flop_ports
}

# glg_mss registers the hand-over ways on their way to the ports, so a port
# laid out alone sees them from a flop too. The quadrant arbiter gets them
# through the cache's split decode and keeps the 40% input delay.
if { [llength [get_ports -quiet arready]] > 0 } {
  set_input_delay -max [expr {$clk_period * 0.10}] {*}$io_clock [get_ports -quiet handover_ways*]
}

# reset leaves a synchronizer in this clock domain early in the cycle
set_input_delay -max [expr {$clk_period * 0.20}] {*}$io_clock [get_ports -quiet rst_n]

# ready, response and interrupt outputs feed the managers' handshake logic,
# which needs the last 40% of the period
set_output_delay -max [expr {$clk_period * 0.40}] {*}$io_clock [all_outputs]

# the phy adapter registers commands and write data without logic in front
set_output_delay -max [expr {$clk_period * 0.25}] {*}$io_clock \
  [get_ports -quiet -filter "direction == output" \
  {dram_row* dram_col* dram_wvalid dram_wdata* dram_wmask* dram_wpoison*}]

# hold: the fastest source is a flop beside the port, and the fastest sink
# has no logic in front of its flop
set_input_delay -min [expr {$clk_period * 0.04}] {*}$io_clock [all_inputs -no_clocks]
set_output_delay -min 0 {*}$io_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
