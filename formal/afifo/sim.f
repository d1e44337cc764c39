-f rtl/stg_common.f
formal/afifo/fv_afifo.sv
formal/afifo/tb.sv
