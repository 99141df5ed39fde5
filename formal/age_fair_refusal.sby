# unbounded, k-induction depth 2
[options]
mode prove
timeout 1200
depth 2

[engines]
# a fresh bitwuzla for each check, which solved the induction step two to four times
# faster than the incremental solver
smtbmc bitwuzla -- --noincr

[script]
read_slang -DSYNTHESIS ewh_pkg.sv ewh_age_fair.sv ewh_age_fair_props.sv ewh_age_fair_formal.sv --top ewh_age_fair_formal
prep -top ewh_age_fair_formal

[files]
../rtl/ewh_pkg.sv
../rtl/ewh_age_fair.sv
ewh_age_fair_props.sv
ewh_age_fair_formal.sv
