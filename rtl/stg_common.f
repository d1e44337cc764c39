rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/lib/stg_sync.sv
rtl/lib/stg_reset_sync.sv
rtl/lib/stg_fifo.sv
rtl/lib/stg_afifo.sv
rtl/lib/stg_ram_sp.sv
rtl/lib/stg_counter64.sv
