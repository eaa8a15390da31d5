`verilator_config

// the single-bit interrupt mask acts inside glg_regs; the interface copy is driven for unit testbenches
lint_off -rule UNUSEDSIGNAL -file "*/glg_cfg_if.sv" -match "*'ecc_single_mask'*"

// the arbiter tracks its own open read-merge-write; the bank's copy feeds the bound checker and testbenches
lint_off -rule UNUSEDSIGNAL -file "*/glg_bank_if.sv" -match "*'rmw_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*/glg_bank_if.sv" -match "*'rmw_row'*"

