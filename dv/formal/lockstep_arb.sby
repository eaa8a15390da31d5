[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
timeout 150

[engines]
smtbmc yices

[script]
prove: read_slang -D GLG_REDUCED glg_pkg.sv glg_fifo.sv glg_sram_1r1w.sv glg_fifo_ram.sv glg_port_skid.sv glg_lockstep_pipe.sv glg_lockstep_cmp.sv glg_be_arb_pick.sv glg_be_arb_quad.sv glg_formal_lockstep_arb.sv --top glg_formal_lockstep_arb
cover: read_slang -D GLG_REDUCED -D GLG_FORMAL_FAULTS glg_pkg.sv glg_fifo.sv glg_sram_1r1w.sv glg_fifo_ram.sv glg_port_skid.sv glg_lockstep_pipe.sv glg_lockstep_cmp.sv glg_be_arb_pick.sv glg_be_arb_quad.sv glg_formal_lockstep_arb.sv --top glg_formal_lockstep_arb
prep -top glg_formal_lockstep_arb
cover: flatten
cover: cutpoint w:u_quad.copy_in

[files]
../../rtl/glg_pkg.sv
../../rtl/glg_fifo.sv
../../rtl/glg_sram_1r1w.sv
../../rtl/glg_fifo_ram.sv
../../rtl/glg_port_skid.sv
../../rtl/glg_lockstep_pipe.sv
../../rtl/glg_lockstep_cmp.sv
../../rtl/glg_be_arb_pick.sv
../../rtl/glg_be_arb_quad.sv
glg_formal_lockstep_arb.sv
