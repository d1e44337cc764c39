-f rtl/stg_common.f
rtl/bg/stg_bg_admit.sv
rtl/bg/stg_bg_engine.sv
formal/guard/fv_guard.sv
formal/guard/tb.sv
