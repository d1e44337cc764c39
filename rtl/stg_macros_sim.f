-f rtl/stg_macros.f
rtl/lib/sim/fakeram7_2048x39.sv
rtl/lib/sim/fakeram7_256x32.sv
rtl/lib/sim/fakeram7_256x256.sv
rtl/lib/sim/fakeram7_128x64.sv
