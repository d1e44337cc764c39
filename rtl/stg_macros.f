rtl/lib/stg_ram_tile.sv
