# unbounded, abc pdr
[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS ewh_pkg.sv ewh_tx_mgr.sv ewh_tx_mgr_props.sv ewh_tx_mgr_formal.sv --top ewh_tx_mgr_formal
prep -top ewh_tx_mgr_formal

[files]
../rtl/ewh_pkg.sv
../rtl/ewh_tx_mgr.sv
ewh_tx_mgr_props.sv
ewh_tx_mgr_formal.sv
