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

# A port of a unit laid out alone that meets a flop of the surrounding design
# with no logic between gets the flop budget: an input delay of 10% of the
# period, or as output delay only the setup of that flop. 60 ps is above the
# worst setup of DFFHQNx1 at the slow corner (56 ps). An entry for * covers
# every unit that has the port. An entry that names its units must match a
# port in each of them, and make budget-check checks every entry against the
# netlist of the parent.
set flop_input_delay [expr {$clk_period * 0.10}]
set flop_output_delay 60
proc flop_budget { units direction patterns } {
  upvar 1 io_clock io_clock flop_input_delay flop_input_delay flop_output_delay flop_output_delay
  if { $units ne "*" && [current_design] ni $units } {
    return
  }
  set ports {}
  foreach pattern $patterns {
    set matched [get_ports -quiet -filter "direction == $direction" $pattern]
    if { $units ne "*" && [llength $matched] == 0 } {
      error "flop budget: [current_design] has no $direction port $pattern"
    }
    lappend ports {*}$matched
  }
  if { [llength $ports] == 0 } {
    return
  }
  if { $direction eq "input" } {
    set_input_delay -max $flop_input_delay {*}$io_clock $ports
  } else {
    set_output_delay -max $flop_output_delay {*}$io_clock $ports
  }
}

# mode and grant inputs: the mode registers in glg_regs, the slot scheduler's
# grant and ownership registers, and the crossbar's grant pipe. The response
# of a port's read or write half comes from the output flops of the response
# crossbar.
flop_budget * input {part_cfg* part_prev* slots* port_cfg* frame_parity dram_enable* dram_timing*
  scrub_interval* ecc_single_mask grant* owns_any* part_grant* part_owns* local_grant* rsp rsp_valid}

# the port's responses come straight from the output flops of the response
# crossbar, as they do for its read and write halves
flop_budget glg_axi_port_flat input {rrsp rrsp_valid wrsp wrsp_valid}

# glg_mss registers the hand-over ways on their way to the ports. The quadrant
# arbiter gets them through the cache's split decode and keeps the 40% input
# delay.
flop_budget {glg_axi_port_flat glg_port_rsv_flat} input {handover_ways*}

# reset leaves a synchronizer in this clock domain early in the cycle
set_input_delay -max [expr {$clk_period * 0.20}] {*}$io_clock [get_ports -quiet rst_n]

# ready, response and interrupt outputs feed the managers' handshake logic,
# which needs the last 40% of the period
set_output_delay -max [expr {$clk_period * 0.40}] {*}$io_clock [all_outputs]

# the phy adapter registers commands and write data without logic in front
set_output_delay -max [expr {$clk_period * 0.25}] {*}$io_clock \
  [get_ports -quiet -filter "direction == output" \
  {dram_row* dram_col* dram_wvalid dram_wdata* dram_wmask* dram_wpoison*}]

# Sub-units laid out alone, by the flops that face their ports in the parent.
# No output of these units qualifies, since each one feeds logic in its
# parent.

# glg_xbar_req_part: the head registers of the input skid buffers of
# glg_xbar_req, which hold the partition of each head as a one-hot valid,
# the read-share hold registers of the DRAM schedulers and the crossbar's
# self-test register
flop_budget glg_xbar_req_part input {head_valid head_lane head_head head_body rd_hold inject_index}

# glg_mshr: the read and compare stage registers of glg_tag, the write stage
# registers of glg_cache and the fill return registers of glg_cache_dram
flop_budget glg_mshr input {r_line c_valid c_walk c_line c_sector}
flop_budget glg_mshr input {open join_entry fetch cmd_idx cmd_line cmd_sector open_way open_way_idx target}
flop_budget glg_mshr input {fill_entry fill_sector}

# glg_cache_flat: the ratio register of the partition's ratio controller
flop_budget glg_cache_flat input {ratio*}

# glg_cache_ratio: the lookup and miss flag registers in the compare stage of
# each slice
flop_budget glg_cache_ratio input {lookup miss}

# glg_regs_part: the frame-start input flop of glg_mss and the busy flag of
# the hand-over walk of slice 0, which the partition reports for both slices.
# The access ports are decoded from the apb inputs and keep the 40% delay.
flop_budget glg_regs_part input {frame_start handover_busy}

# glg_be_arb_quad: the output registers of its bank quadrant, the init flag of
# glg_bank, the slot scheduler's grant delay line and the lane registers of
# the crossbar's partition stage. The cache heads of both slices are read
# from the queues of glg_cache and keep the 40% delay.
flop_budget glg_be_arb_quad input {rd rd_valid ack ack_valid rmw_wr_ready scrub_row scrub_valid init_done}
flop_budget glg_be_arb_quad input {owned lane_valid lane_req}

# the reserved lanes of a partition: the release registers of each port's
# reserved booking. A read's write bit and port number are constants of the
# port, so they keep the 40% input delay.
flop_budget glg_xbar_rsv_req input {rd_valid rd_part rd_quad rd_row}
flop_budget glg_xbar_rsv_req input {wr_valid wr_part wr_quad wr_req}

# the reserved return pipes: the reserved read valid of each bank quadrant.
# Some bits of ret_rsp are formed in the quadrant, so it keeps the 40% input
# delay.
flop_budget glg_xbar_rsv_ret input {ret_valid}

# the read response network: the head register of the response queue of each
# quadrant and of each slice's DRAM side. Its valid is formed from the queue
# state and keeps the 40% delay.
flop_budget glg_xbar_rsp_flat input {src_data src_port inject_index}

# glg_dram_queue: the scheduler's input request, timing, release and bank
# mask registers, and the open row state of glg_dram_bank. One layout stands
# for both queues, and release_idx is left out because the write queue gets
# it from logic in glg_dram_write_data.
flop_budget glg_dram_queue input {age_cap alloc_dsec alloc_tag cam_dsec open open_row release_en}
flop_budget glg_dram_queue input {bank_col_ok group_col_ok bank_act_ok bank_pre_ok}

# port halves: the class and frame parity registers of glg_regs, the output
# registers of the address decode (glg_cube_map), and for the read half the
# write half's event acknowledgement
flop_budget glg_port_wr input {accel aw_epoch map_out}
flop_budget glg_port_rd input {accel ar_epoch map_out evt_block}

# glg_port_rsv: the output registers of both address decodes, and the port
# registers of the reserved return pipes in glg_xbar_rsv
flop_budget glg_port_rsv_flat input {map_rd_out map_rd_out_valid map_wr_out map_wr_out_valid}
flop_budget glg_port_rsv_flat input {rsv_rsp rsv_rsp_valid}

# hold: the fastest source is a flop beside the port and the fastest sink a
# flop with no logic in front. At BC DFFHQNx1 switches 32 ps after its clock,
# less the 10 ps of skew allowed between units, and the DFFHQN flops need up
# to 34 ps of hold after it.
set_input_delay -min 22 {*}$io_clock [all_inputs -no_clocks]
set_output_delay -min -34 {*}$io_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
