-f rtl/stg_common.f
-f rtl/bg/bg.f
-f rtl/mac/mac.f
dv/unit/bg/tb.sv
