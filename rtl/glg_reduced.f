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
rtl/glg_bfp_enc.sv
rtl/glg_bfp_dec.sv
rtl/glg_cube_map.sv
rtl/glg_rsv_pkg.sv
rtl/glg_rsv_agu.sv
rtl/glg_rsv_dec_q.sv
rtl/glg_rsv_rd_front.sv
rtl/glg_rsv_wr_front.sv
rtl/glg_rsv_book.sv
rtl/glg_rsv_rd_ret.sv
rtl/glg_rsv_wr_ret.sv
rtl/glg_port_rsv.sv
rtl/glg_axi_port.sv
rtl/glg_rr_arb.sv
rtl/glg_lockstep_pipe.sv
rtl/glg_lockstep_cmp.sv
rtl/glg_rr_arb_lockstep.sv
rtl/glg_sram_1r1w.sv
rtl/glg_port_skid.sv
rtl/glg_port_freelist.sv
rtl/glg_port_burst.sv
rtl/glg_port_order.sv
rtl/glg_port_rob.sv
rtl/glg_port_mapq.sv
rtl/glg_port_rd.sv
rtl/glg_port_wr.sv
rtl/glg_port_inflight.sv
rtl/glg_port_be.sv
rtl/glg_xbar_req_part.sv
rtl/glg_xbar_req.sv
rtl/glg_xbar_rsp.sv
rtl/glg_xbar_rsv_req.sv
rtl/glg_xbar_rsv_ret.sv
rtl/glg_xbar_rsv.sv
rtl/glg_xbar.sv
rtl/glg_slot_core.sv
rtl/glg_slot_sched.sv
rtl/glg_fifo.sv
rtl/glg_fifo_ram.sv
rtl/glg_sram_1p.sv
rtl/glg_ecc_enc.sv
rtl/glg_ecc_dec.sv
rtl/glg_amo_alu.sv
rtl/glg_aou.sv
rtl/glg_be_arb_pick.sv
rtl/glg_be_arb_quad.sv
rtl/glg_be_arb.sv
rtl/glg_bank_quad.sv
rtl/glg_bank.sv
rtl/glg_cache_pkg.sv
rtl/glg_cache_rspq.sv
rtl/glg_cache_dram.sv
rtl/glg_cache_walk.sv
rtl/glg_cache_ratio.sv
rtl/glg_cache_quad.sv
rtl/glg_cache_decide.sv
rtl/glg_tag_repl.sv
rtl/glg_cache_victim.sv
rtl/glg_mshr_wb.sv
rtl/glg_tag.sv
rtl/glg_mshr_apply.sv
rtl/glg_mshr.sv
rtl/glg_cache.sv
rtl/glg_dram_bank.sv
rtl/glg_dram_queue.sv
rtl/glg_dram_refresh.sv
rtl/glg_dram_write_data.sv
rtl/glg_dram_response.sv
rtl/glg_dram_sched.sv
rtl/glg_partition.sv
rtl/glg_regs_part.sv
rtl/glg_regs_stream.sv
rtl/glg_regs_dram.sv
rtl/glg_regs_err.sv
rtl/glg_regs_safety.sv
rtl/glg_regs.sv
rtl/glg_mss.sv
