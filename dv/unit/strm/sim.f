-f rtl/stg_common.f
-f rtl/strm/strm.f
dv/unit/strm/tb.sv
