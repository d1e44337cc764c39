-f rtl/stg_common.f
-f rtl/cal/cal.f
dv/unit/cal/cal_model.sv
dv/unit/cal/tb.sv
