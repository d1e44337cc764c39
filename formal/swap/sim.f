-f rtl/stg_common.f
-f rtl/cal/cal.f
formal/swap/fv_swap.sv
formal/swap/tb.sv
