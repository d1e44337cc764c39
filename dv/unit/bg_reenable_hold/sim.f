+define+BG_REENABLE_HOLD_ALONE
-f rtl/stg_common.f
-f rtl/bg/bg.f
-f rtl/mac/mac.f
dv/models/stg_dv_pkg.sv
dv/unit/bg/tb.sv
