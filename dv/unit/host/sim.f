-f rtl/stg_common.f
-f rtl/host/host.f
dv/unit/host/tb.sv
