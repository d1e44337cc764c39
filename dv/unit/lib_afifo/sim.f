-f rtl/stg_common.f
dv/unit/lib_afifo/afifo_harness.sv
dv/unit/lib_afifo/tb.sv
