-f rtl/stg_common.f
-f rtl/host/host.f
dv/models/stg_dv_pkg.sv
dv/unit/host/tb.sv
