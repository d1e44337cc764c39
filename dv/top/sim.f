-f rtl/stg.f
-f dv/top/tb.f
