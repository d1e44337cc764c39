--timescale 1ps/1ps
+incdir+dv/top
dv/models/stg_dv_pkg.sv
dv/models/stg_capture.sv
dv/models/stg_replay_ref.sv
dv/models/stg_ref_model.sv
dv/models/stg_scoreboard.sv
dv/models/stg_rx_ref.sv
dv/models/stg_link_model.sv
dv/models/stg_rx_source.sv
dv/models/stg_rx_model.sv
dv/models/stg_axi_host.sv
dv/models/stg_gm_model.sv
dv/models/stg_axi_mem.sv
dv/top/tb.sv
