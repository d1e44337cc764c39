-f rtl/stg_common.f
formal/fifo/fv_fifo.sv
formal/fifo/tb.sv
