+define+AFIFO_RESET_ALONE
-f rtl/stg_common.f
dv/unit/lib_afifo/afifo_harness.sv
dv/unit/lib_afifo/afifo_offer.sv
dv/unit/lib_afifo/tb.sv
