-f rtl/stg_common.f
dv/unit/lib_ram/ram_harness.sv
dv/unit/lib_ram/tb.sv
