-f rtl/stg_common.f
-f rtl/replay/replay.f
formal/replay/fv_replay.sv
formal/replay/tb.sv
