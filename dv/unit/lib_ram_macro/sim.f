+define+STG_ASAP7_MACROS
-f rtl/stg_common.f
-f rtl/stg_macros_sim.f
dv/unit/lib_ram/ram_harness.sv
dv/unit/lib_ram/tb.sv
