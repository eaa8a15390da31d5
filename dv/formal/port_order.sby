[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20
timeout 150

[engines]
smtbmc yices

[script]
read_slang -D GLG_REDUCED glg_pkg.sv glg_rr_arb.sv glg_port_freelist.sv glg_port_order.sv glg_formal_port_order.sv --top glg_formal_port_order
prep -top glg_formal_port_order
memory_map
opt -fast

[files]
../../rtl/glg_pkg.sv
../../rtl/glg_rr_arb.sv
../../rtl/glg_port_freelist.sv
../../rtl/glg_port_order.sv
glg_formal_port_order.sv
