-f rtl/stg_common.f
-f rtl/replay/replay.f
+incdir+dv/unit/replay
dv/unit/replay/tb.sv
