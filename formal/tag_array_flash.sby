# unbounded, k-induction depth 2
[options]
mode prove
timeout 1200
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS ewh_pkg.sv ewh_regfile_1r1w.sv ewh_plru.sv ewh_secded_enc.sv ewh_secded_dec.sv ewh_tag_array.sv ewh_tag_array_props.sv ewh_tag_array_formal.sv --top ewh_tag_array_formal
prep -top ewh_tag_array_formal

[files]
../rtl/ewh_pkg.sv
abstract/ewh_regfile_1r1w.sv
abstract/ewh_plru.sv
../rtl/ewh_secded_enc.sv
../rtl/ewh_secded_dec.sv
../rtl/ewh_tag_array.sv
ewh_tag_array_props.sv
ewh_tag_array_formal.sv
