[tasks]
all general
pair fixed
reach fixed

[options]
~reach: mode bmc
general: depth 15
pair: depth 24
reach: mode cover
# each cover trace gets its VCD from yosys sim replaying the witness, not from asking the solver
# for every signal at every step, which took most of the cover time
reach: vcd_sim on
reach: depth 24

[engines]
# memories as flip-flops (memory_map -formal) rather than SMT arrays: the same model, solved
# in a fraction of the time for the fixed stimulus. The general task keeps its arrays: flops
# measured no faster through step 13 there, and its last step was not measured either way
all: smtbmc bitwuzla
fixed: smtbmc --nomem bitwuzla

[script]
general: read_slang -DSYNTHESIS -DFORMAL stg_pkg.sv stg_regmap_pkg.sv stg_fifo.sv stg_ram_sp.sv stg_cal_pkg.sv fv_cal_anchor.sv stg_cal_bank.sv stg_cal_swap.sv stg_cal_walk.sv stg_cal_engine.sv fv_swap.sv --top fv_swap
fixed: read_slang -DSYNTHESIS -DFORMAL -DREACH stg_pkg.sv stg_regmap_pkg.sv stg_fifo.sv stg_ram_sp.sv stg_cal_pkg.sv fv_cal_anchor.sv stg_cal_bank.sv stg_cal_swap.sv stg_cal_walk.sv stg_cal_engine.sv fv_swap.sv --top fv_swap
prep -top fv_swap
reach: chformal -assert -remove

[files]
rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/lib/stg_fifo.sv
rtl/lib/stg_ram_sp.sv
rtl/cal/stg_cal_pkg.sv
formal/swap/fv_cal_anchor.sv
rtl/cal/stg_cal_bank.sv
rtl/cal/stg_cal_swap.sv
rtl/cal/stg_cal_walk.sv
rtl/cal/stg_cal_engine.sv
formal/swap/fv_swap.sv
