[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL stg_pkg.sv stg_regmap_pkg.sv stg_fifo.sv stg_ram_sp.sv stg_rx_pkg.sv stg_rx_row_update.sv stg_rx_stream_bank.sv stg_rx_stream.sv fv_rxq.sv --top fv_rxq
prep -top fv_rxq

[files]
build/mutants/equivalence/49/rtl/stg_pkg.sv
build/mutants/equivalence/49/rtl/stg_regmap_pkg.sv
build/mutants/equivalence/49/rtl/lib/stg_fifo.sv
build/mutants/equivalence/49/rtl/lib/stg_ram_sp.sv
build/mutants/equivalence/49/rtl/rx/stg_rx_pkg.sv
build/mutants/equivalence/49/rtl/rx/stg_rx_row_update.sv
build/mutants/equivalence/49/rtl/rx/stg_rx_stream_bank.sv
build/mutants/equivalence/49/rtl/rx/stg_rx_stream.sv
formal/rxq/fv_rxq.sv
