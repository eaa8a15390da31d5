rtl/glg_be_arb_chk.sv
rtl/glg_fifo_ram_chk.sv
rtl/glg_be_arb_rsv_chk.sv
rtl/glg_bank_chk.sv
rtl/glg_axi_port_chk.sv
rtl/glg_port_inflight_chk.sv
rtl/glg_port_rd_chk.sv
rtl/glg_dram_sched_chk.sv
rtl/glg_dram_response_chk.sv
rtl/glg_cube_map_chk.sv
rtl/glg_slot_sched_chk.sv
rtl/glg_xbar_chk.sv
rtl/glg_regs_chk.sv
rtl/glg_port_rsv_chk.sv
rtl/glg_rsv_rd_front_chk.sv
rtl/glg_tag_chk.sv
rtl/glg_mshr_chk.sv
rtl/glg_cache_chk.sv
rtl/glg_cache_ratio_chk.sv
rtl/glg_partition_chk.sv
rtl/glg_port_order_chk.sv
rtl/glg_port_rob_chk.sv
rtl/glg_bfp_enc_chk.sv
