`verilator_config

// these units take Cfg for a uniform parameter list and read only package widths
lint_off -rule UNUSEDPARAM -file "*ewh_store_buffer.sv" -match "*'Cfg'*"
lint_off -rule UNUSEDPARAM -file "*ewh_drain.sv" -match "*'Cfg'*"
lint_off -rule UNUSEDPARAM -file "*ewh_snoop.sv" -match "*'Cfg'*"
lint_off -rule UNUSEDPARAM -file "*ewh_plru.sv" -match "*'Cfg'*"

// the poison bits of fill beats are carried by the channel ahead of the fill path that installs them
lint_off -rule UNUSEDSIGNAL -file "*ewh_mshr.sv" -match "*'fill_dat_i'*"

// the check bits and poison read from the data array reach the fill and snoop paths ahead of
// their decoders
lint_off -rule UNUSEDSIGNAL -file "*ewh_fill.sv" -match "*'macro_rmeta_i'*"
lint_off -rule UNUSEDSIGNAL -file "*ewh_snoop.sv" -match "*'macro_rmeta_i'*"

// the drain and the snoop unit do not act on a tag error of the control copy yet
lint_off -rule UNUSEDSIGNAL -file "*/ewh_drain.sv" -match "*ctrl_result_i*"
lint_off -rule UNUSEDSIGNAL -file "*/ewh_snoop.sv" -match "*ctrl_result_i*"
