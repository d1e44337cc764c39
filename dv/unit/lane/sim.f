-f rtl/stg_common.f
-f rtl/hdr/hdr.f
-f rtl/pay/pay.f
-f rtl/csum/csum.f
dv/unit/lane/lane_model.sv
dv/unit/lane/tb.sv
