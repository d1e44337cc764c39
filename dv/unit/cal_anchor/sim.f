-f rtl/stg_common.f
-f rtl/cal/cal.f
dv/unit/cal_anchor/tb.sv
