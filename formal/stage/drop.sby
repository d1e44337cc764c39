[tasks]
integrity
reach

[options]
integrity: mode bmc
integrity: depth 24
reach: mode cover
reach: vcd_sim on
reach: depth 32

[engines]
smtbmc --nomem bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL stg_pkg.sv stg_fifo.sv stg_ram_sp.sv stg_stage_buf.sv stg_stage_rewind.sv stg_stage.sv fv_stage_flush.sv --top fv_stage_flush
prep -top fv_stage_flush

[files]
rtl/stg_pkg.sv
rtl/lib/stg_fifo.sv
rtl/lib/stg_ram_sp.sv
rtl/stage/stg_stage_buf.sv
rtl/stage/stg_stage_rewind.sv
rtl/stage/stg_stage.sv
formal/stage/fv_stage_flush.sv
