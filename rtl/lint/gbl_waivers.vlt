`verilator_config

// The packages hold every constant of the block; each build and unit uses a part
lint_off -rule UNUSEDPARAM -file "*/gbl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/gbl_cfg_pkg.sv"

// Delay-line valids are compared with the walk's valid by the bound top checker
lint_off -rule UNUSEDSIGNAL -file "*/gbl_top.sv" -match "*key_dly_valid_c35*"
lint_off -rule UNUSEDSIGNAL -file "*/gbl_top.sv" -match "*hash_dly_valid_c35*"

// A free takes the pool and units of an allocation slot's request, not its reserve bit
lint_off -rule UNUSEDSIGNAL -file "*/gbl_route_update.sv" -match "*free_now_req*"

// The pool's checker compares the lists named a clock ahead with the zone and order flops
lint_off -rule UNUSEDSIGNAL -file "*/gbl_node_alloc_pool.sv" -match "*'op_list'*"
lint_off -rule UNUSEDSIGNAL -file "*/gbl_node_alloc_pool.sv" -match "*'split_list'*"
