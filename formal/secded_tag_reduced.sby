# unbounded, k-induction depth 2
[options]
mode prove
timeout 1200
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DEWH_REDUCED -G Tag=1 ewh_pkg.sv ewh_secded_enc.sv ewh_secded_dec.sv ewh_secded_props.sv ewh_secded_formal.sv --top ewh_secded_formal
prep -top ewh_secded_formal

[files]
../rtl/ewh_pkg.sv
../rtl/ewh_secded_enc.sv
../rtl/ewh_secded_dec.sv
ewh_secded_props.sv
ewh_secded_formal.sv
