-f rtl/stg_common.f
rtl/rx/stg_rx_pkg.sv
rtl/rx/stg_rx_row_update.sv
rtl/rx/stg_rx_stream_bank.sv
rtl/rx/stg_rx_stream.sv
formal/rxq/fv_rxq.sv
formal/rxq/tb.sv
