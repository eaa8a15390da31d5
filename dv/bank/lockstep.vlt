`verilator_config

// the lockstep tests force the main arbiter's lane or cache pick for one cycle
forceable -module "glg_be_arb_pick" -var "pick_lane"
forceable -module "glg_be_arb_pick" -var "pick_cache"
