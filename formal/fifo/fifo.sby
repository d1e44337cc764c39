[tasks]
depth1
depth3
depth4

[options]
mode prove
depth1: depth 4
depth3: depth 8
depth4: depth 10

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL stg_pkg.sv stg_fifo.sv fv_fifo.sv --top fv_fifo \
depth1: -G DEPTH=1
depth3: -G DEPTH=3
depth4: -G DEPTH=4
prep -top fv_fifo

[files]
rtl/stg_pkg.sv
rtl/lib/stg_fifo.sv
formal/fifo/fv_fifo.sv
