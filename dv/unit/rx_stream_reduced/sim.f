-f rtl/stg_common.f
-f rtl/rx/rx.f
+incdir+dv/unit/rx_stream
dv/models/stg_dv_pkg.sv
dv/models/stg_rx_ref.sv
dv/unit/rx_stream/rx_stream_bench.sv
dv/unit/rx_stream_reduced/tb.sv
