--timescale 1ps/1ps
rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
dv/models/stg_dv_pkg.sv
dv/models/stg_capture.sv
dv/models/stg_replay_ref.sv
dv/models/stg_axi_mem.sv
dv/unit/replay_models/tb.sv
