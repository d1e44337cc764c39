--timescale 1ps/1ps
rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/lib/sim/fakeram7_2048x39.sv
rtl/lib/sim/fakeram7_256x32.sv
rtl/lib/sim/fakeram7_256x256.sv
rtl/lib/sim/fakeram7_128x64.sv
dv/netlist/tb.sv
