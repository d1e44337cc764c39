-f rtl/stg_common.f
-f rtl/stage/stage.f
dv/unit/stage/tb.sv
