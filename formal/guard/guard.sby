[options]
mode prove
depth 5

[engines]
# bitwuzla without its abstraction module, which by default treats the multipliers of 33 bits and
# up (here the 36-bit budget products) lazily: measured about a tenth faster (311 s against 344 s)
smtbmc bitwuzla --abstraction=false

[script]
read_slang -DSYNTHESIS -DFORMAL stg_pkg.sv stg_regmap_pkg.sv stg_bg_admit.sv stg_bg_engine.sv fv_guard.sv --top fv_guard
prep -top fv_guard

[files]
rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/bg/stg_bg_admit.sv
rtl/bg/stg_bg_engine.sv
formal/guard/fv_guard.sv
