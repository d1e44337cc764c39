[options]
mode bmc
depth 40
multiclock on

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL stg_sync.sv stg_reset_sync.sv stg_afifo.sv fv_afifo.sv --top fv_afifo
prep -top fv_afifo

[files]
rtl/lib/stg_sync.sv
rtl/lib/stg_reset_sync.sv
rtl/lib/stg_afifo.sv
formal/afifo/fv_afifo.sv
