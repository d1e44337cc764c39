[tasks]
integrity
reach

[options]
integrity: mode bmc
integrity: depth 20
reach: mode cover
# each cover trace gets its VCD from yosys sim replaying the witness, not from asking the solver
# for every signal at every step, which took most of the cover time
reach: vcd_sim on
reach: depth 28

[engines]
# memories as flip-flops (memory_map -formal) rather than SMT arrays: the same model, measured a
# little faster for the bounded proof (100 to 144 s against 155 s)
smtbmc --nomem bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL stg_pkg.sv stg_fifo.sv stg_ram_sp.sv stg_stage_buf.sv fv_stage.sv --top fv_stage
prep -top fv_stage
chformal -assert -remove c:space_counted c:queues_in_step c:records_chained c:lane_consistent
chformal -assert -remove c:streaming_counted c:tracked_in_place c:lines_held c:words_zero

[files]
rtl/stg_pkg.sv
rtl/lib/stg_fifo.sv
rtl/lib/stg_ram_sp.sv
rtl/stage/stg_stage_buf.sv
formal/stage/fv_stage.sv
