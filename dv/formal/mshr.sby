[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 12
timeout 150

[engines]
smtbmc yices

[script]
read_slang -D GLG_REDUCED -D GLG_FORMAL_MSHRS=4 glg_pkg.sv glg_cache_pkg.sv glg_rr_arb.sv glg_sram_1r1w.sv glg_amo_alu.sv glg_mshr_apply.sv glg_mshr.sv glg_formal_mshr.sv --top glg_formal_mshr
prep -top glg_formal_mshr
cutpoint t:$mem_v2
opt -fast

[files]
../../rtl/glg_pkg.sv
../../rtl/glg_cache_pkg.sv
../../rtl/glg_rr_arb.sv
../../rtl/glg_sram_1r1w.sv
../../rtl/glg_amo_alu.sv
../../rtl/glg_mshr_apply.sv
../../rtl/glg_mshr.sv
glg_formal_mshr.sv
