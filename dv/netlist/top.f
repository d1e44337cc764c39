rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/rx/stg_rx_pkg.sv
rtl/lib/sim/fakeram7_2048x39.sv
rtl/lib/sim/fakeram7_256x32.sv
rtl/lib/sim/fakeram7_256x256.sv
rtl/lib/sim/fakeram7_128x64.sv
dv/netlist/stg_top.sv
+define+STG_TB_NETLIST
-f dv/top/tb.f
