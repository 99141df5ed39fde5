`verilator_config

// these units take Cfg for a uniform parameter list and read only package widths
lint_off -rule UNUSEDPARAM -file "*ewh_store_buffer.sv" -match "*'Cfg'*"
lint_off -rule UNUSEDPARAM -file "*ewh_snoop.sv" -match "*'Cfg'*"
lint_off -rule UNUSEDPARAM -file "*ewh_plru.sv" -match "*'Cfg'*"
