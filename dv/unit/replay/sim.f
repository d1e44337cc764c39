-f rtl/stg_common.f
-f rtl/replay/replay.f
dv/unit/replay/tb.sv
