[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS stg_pkg.sv stg_regmap_pkg.sv stg_strm_pkg.sv stg_strm_regs.sv mutant.sv miter_strm_regs.sv --top miter_strm_regs --unroll-limit 100000
prep -top miter_strm_regs

[files]
rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/strm/stg_strm_pkg.sv
rtl/strm/stg_strm_regs.sv
build/mutants/equivalence/76/mutant.sv
dv/mutants/equivalence/miter_strm_regs.sv
