# The harness runs the engine, which holds the request limit and the original admission, beside
# the mutated admission fed with the same signals. Its assumptions are those of the pool and the
# job path around the engine: a done answers only a request the engine handed over, and a take
# only removes a job that is in the pool. Everything else is a free input.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS stg_pkg.sv stg_regmap_pkg.sv stg_bg_admit.sv stg_bg_engine.sv mutant.sv miter_bg_admit.sv --top miter_bg_admit
prep -top miter_bg_admit

[files]
rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/bg/stg_bg_admit.sv
rtl/bg/stg_bg_engine.sv
build/mutants/equivalence/67/mutant.sv
dv/mutants/equivalence/miter_bg_admit.sv
