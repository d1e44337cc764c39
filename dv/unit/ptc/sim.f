-f rtl/stg_common.f
-f rtl/ptc/ptc.f
dv/unit/ptc/tb.sv
