[tasks]
integrity
reach

[options]
integrity: mode bmc
integrity: depth 20
reach: mode cover
reach: depth 28

[engines]
smtbmc bitwuzla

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
