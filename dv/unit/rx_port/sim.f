-f rtl/stg_common.f
-f rtl/rx/rx.f
dv/unit/rx_port/tb.sv
