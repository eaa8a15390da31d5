[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
timeout 150
cover: mode cover
cover: depth 24
# smtbmc's own VCD dump reads every harness signal back from the solver, which took
# most of the cover run, so the traces are simulated from the witness files instead
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D GLG_REDUCED glg_pkg.sv glg_rsv_pkg.sv glg_sram_1r1w.sv glg_rsv_book.sv glg_formal_rsv_book.sv --top glg_formal_rsv_book
prep -top glg_formal_rsv_book
cutpoint t:$mul
memory_map
opt -fast

[files]
../../rtl/glg_pkg.sv
../../rtl/glg_rsv_pkg.sv
../../rtl/glg_sram_1r1w.sv
../../rtl/glg_rsv_book.sv
glg_formal_rsv_book.sv
