[tasks]
queue
reach

[options]
queue: mode prove
queue: depth 10
reach: mode cover
# each cover trace gets its VCD from yosys sim replaying the witness, not from asking the solver
# for every signal at every step, which took most of the cover time
reach: vcd_sim on
reach: depth 24

[engines]
# the covers with memories as flip-flops (memory_map -formal) rather than SMT arrays: the same
# model, solved in about half the time. The proof measured the same either way and keeps its arrays
queue: smtbmc bitwuzla
reach: smtbmc --nomem bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL stg_pkg.sv stg_regmap_pkg.sv stg_fifo.sv stg_ram_sp.sv stg_rx_pkg.sv stg_rx_row_update.sv stg_rx_stream_bank.sv stg_rx_stream.sv fv_rxq.sv --top fv_rxq
prep -top fv_rxq

[files]
rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/lib/stg_fifo.sv
rtl/lib/stg_ram_sp.sv
rtl/rx/stg_rx_pkg.sv
rtl/rx/stg_rx_row_update.sv
rtl/rx/stg_rx_stream_bank.sv
rtl/rx/stg_rx_stream.sv
formal/rxq/fv_rxq.sv
