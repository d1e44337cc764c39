-f rtl/stg_common.f
-f rtl/ptc/ptc.f
-f rtl/host/host.f
-f rtl/cal/cal.f
-f rtl/bg/bg.f
-f rtl/strm/strm.f
-f rtl/hdr/hdr.f
-f rtl/pay/pay.f
-f rtl/csum/csum.f
-f rtl/stage/stage.f
-f rtl/mac/mac.f
-f rtl/stat/stat.f
-f rtl/rx/rx.f
-f rtl/replay/replay.f
rtl/stg_top.sv
