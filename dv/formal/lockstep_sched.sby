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
prove: read_slang -D GLG_REDUCED glg_pkg.sv glg_cfg_if.sv glg_lockstep_pipe.sv glg_lockstep_cmp.sv glg_slot_core.sv glg_slot_sched.sv glg_formal_lockstep_sched.sv --top glg_formal_lockstep_sched
cover: read_slang -D GLG_REDUCED -D GLG_FAULT_COVER glg_pkg.sv glg_cfg_if.sv glg_lockstep_pipe.sv glg_lockstep_cmp.sv glg_slot_core.sv glg_slot_sched.sv glg_formal_lockstep_sched.sv --top glg_formal_lockstep_sched
prep -top glg_formal_lockstep_sched
cover: flatten
cover: cutpoint w:u_slot_sched.u_main.slot_index

[files]
../../rtl/glg_pkg.sv
../../rtl/glg_cfg_if.sv
../../rtl/glg_lockstep_pipe.sv
../../rtl/glg_lockstep_cmp.sv
../../rtl/glg_slot_core.sv
../../rtl/glg_slot_sched.sv
glg_formal_lockstep_sched.sv
