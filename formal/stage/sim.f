-f rtl/stg_common.f
rtl/stage/stg_stage_buf.sv
rtl/stage/stg_stage_rewind.sv
rtl/stage/stg_stage.sv
formal/stage/fv_stage.sv
formal/stage/fv_stage_flush.sv
formal/stage/tb.sv
