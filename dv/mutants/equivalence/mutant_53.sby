[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS stg_pkg.sv stg_replay_pkg.sv stg_fifo.sv stg_replay_emit.sv mutant.sv miter_replay_emit.sv --top miter_replay_emit -G PEND_DEPTH=16
prep -top miter_replay_emit

[files]
rtl/stg_pkg.sv
rtl/replay/stg_replay_pkg.sv
rtl/lib/stg_fifo.sv
rtl/replay/stg_replay_emit.sv
build/mutants/equivalence/53/mutant.sv
dv/mutants/equivalence/miter_replay_emit.sv
