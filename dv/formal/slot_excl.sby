[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 24
timeout 150

[engines]
smtbmc yices

[script]
read_slang -D GLG_REDUCED glg_pkg.sv glg_sreq_if.sv glg_rrsp_if.sv glg_wrsp_if.sv glg_rsv_lane_if.sv glg_rsv_rsp_if.sv glg_bank_if.sv glg_cfg_if.sv glg_fifo.sv glg_sram_1r1w.sv glg_fifo_ram.sv glg_port_skid.sv glg_lockstep_pipe.sv glg_lockstep_cmp.sv glg_slot_core.sv glg_slot_sched.sv glg_be_arb_pick.sv glg_be_arb_quad.sv glg_be_arb.sv glg_formal_slot_excl.sv --top glg_formal_slot_excl
prep -top glg_formal_slot_excl

[files]
../../rtl/glg_pkg.sv
../../rtl/glg_sreq_if.sv
../../rtl/glg_rrsp_if.sv
../../rtl/glg_wrsp_if.sv
../../rtl/glg_rsv_lane_if.sv
../../rtl/glg_rsv_rsp_if.sv
../../rtl/glg_bank_if.sv
../../rtl/glg_cfg_if.sv
../../rtl/glg_fifo.sv
../../rtl/glg_sram_1r1w.sv
../../rtl/glg_fifo_ram.sv
../../rtl/glg_port_skid.sv
../../rtl/glg_lockstep_pipe.sv
../../rtl/glg_lockstep_cmp.sv
../../rtl/glg_slot_core.sv
../../rtl/glg_slot_sched.sv
../../rtl/glg_be_arb_pick.sv
../../rtl/glg_be_arb_quad.sv
../../rtl/glg_be_arb.sv
glg_formal_slot_excl.sv
