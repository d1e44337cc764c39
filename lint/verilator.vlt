`verilator_config

// The shared packages hold every constant of the block and the register map, and a build or a
// unit linted alone reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/stg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/stg_regmap_pkg.sv"

// BITS selects macros or flops, and is read only when the macro build is defined.
lint_off -rule UNUSEDPARAM -file "*rtl/lib/stg_ram_sp.sv" -match "*'BITS'*"
