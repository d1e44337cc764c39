[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS stg_pkg.sv stg_regmap_pkg.sv stg_cal_anchor.sv mutant.sv miter_anchor.sv --top miter_anchor -G MUTATED_STATE=3
prep -top miter_anchor

[files]
rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/cal/stg_cal_anchor.sv
build/mutants/equivalence/7/mutant.sv
dv/mutants/equivalence/miter_anchor.sv
