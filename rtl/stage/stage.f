rtl/stage/stg_stage_buf.sv
rtl/stage/stg_stage_rewind.sv
rtl/stage/stg_stage.sv
