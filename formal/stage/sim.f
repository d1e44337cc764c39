-f rtl/stg_common.f
rtl/stage/stg_stage_buf.sv
formal/stage/fv_stage.sv
formal/stage/tb.sv
