-f rtl/stg_common.f
-f rtl/mac/mac.f
dv/unit/mac/tb.sv
