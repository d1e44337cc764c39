-f rtl/stg_common.f
dv/unit/lib_sync/tb.sv
