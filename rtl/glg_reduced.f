+define+GLG_REDUCED
rtl/glg_pkg.sv
rtl/glg_sreq_if.sv
rtl/glg_rrsp_if.sv
rtl/glg_wrsp_if.sv
rtl/glg_rsv_port_if.sv
rtl/glg_rsv_lane_if.sv
rtl/glg_rsv_rsp_if.sv
rtl/glg_dreq_if.sv
rtl/glg_dram_if.sv
rtl/glg_bank_if.sv
rtl/glg_cfg_if.sv
rtl/glg_cube_map.sv
rtl/glg_port_rsv.sv
rtl/glg_axi_port.sv
rtl/glg_xbar.sv
rtl/glg_slot_sched.sv
rtl/glg_be_arb.sv
rtl/glg_bank.sv
rtl/glg_cache.sv
rtl/glg_dram_sched.sv
rtl/glg_partition.sv
rtl/glg_regs.sv
rtl/glg_mss.sv
