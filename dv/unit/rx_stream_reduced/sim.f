-f rtl/stg_common.f
rtl/rx/stg_rx_pkg.sv
rtl/rx/stg_rx_row_update.sv
rtl/rx/stg_rx_stream_bank.sv
rtl/rx/stg_rx_stream.sv
+incdir+dv/unit/rx_stream
dv/models/stg_rx_ref.sv
dv/unit/rx_stream/rx_stream_bench.sv
dv/unit/rx_stream_reduced/tb.sv
