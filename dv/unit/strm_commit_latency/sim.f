+define+STRM_COMMIT_LATENCY_ALONE
-f rtl/stg_common.f
-f rtl/strm/strm.f
dv/models/stg_dv_pkg.sv
dv/unit/strm/tb.sv
