rtl/stat/stg_stat_pkg.sv
rtl/stat/stg_stat_strm.sv
rtl/stat/stg_stat_ts.sv
rtl/stat/stg_stat.sv
