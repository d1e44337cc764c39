-f rtl/stg_common.f
dv/unit/lib_fifo/fifo_harness.sv
dv/unit/lib_fifo/tb.sv
