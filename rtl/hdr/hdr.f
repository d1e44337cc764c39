rtl/hdr/stg_lane_pkg.sv
rtl/hdr/stg_hdr_lane.sv
rtl/hdr/stg_hdr.sv
