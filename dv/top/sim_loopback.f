+define+STG_TB_NO_DUT
rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/rx/stg_rx_pkg.sv
-f dv/top/tb.f
