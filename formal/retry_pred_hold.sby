# unbounded, k-induction depth 2
[options]
mode prove
timeout 1200
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS ewh_pkg.sv ewh_retry_pred.sv ewh_retry_pred_props.sv ewh_retry_pred_formal.sv --top ewh_retry_pred_formal
prep -top ewh_retry_pred_formal

[files]
../rtl/ewh_pkg.sv
../rtl/ewh_retry_pred.sv
ewh_retry_pred_props.sv
ewh_retry_pred_formal.sv
