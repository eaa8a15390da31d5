`verilator_config

// combinational signals that test_safety forces for one cycle
forceable -module "glg_slot_sched" -var "table_read_index"
forceable -module "glg_slot_core" -var "grant"
forceable -module "glg_be_arb_pick" -var "cmd_valid"
forceable -module "glg_be_arb_pick" -var "compare"
