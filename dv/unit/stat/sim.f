-f rtl/stg_common.f
-f rtl/stat/stat.f
dv/unit/stat/tb.sv
