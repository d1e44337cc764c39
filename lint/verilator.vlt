`verilator_config

// The shared packages hold every constant of the block and the register map, and a build or a
// unit linted alone reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/stg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/stg_regmap_pkg.sv"

// BITS selects macros or flops, and is read only when the macro build is defined.
lint_off -rule UNUSEDPARAM -file "*rtl/lib/stg_ram_sp.sv" -match "*'BITS'*"

// A reset synchronizer shifts ones through the flops that its own output resets elsewhere, which
// is the intended structure.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/stg_reset_sync.sv" -match "*chain*"

// Port numbers are PORT_W bits wide in every build, so the one-port build indexes its one-element
// per-port arrays with a wider value that is always zero there.
lint_off -rule WIDTHTRUNC -file "*rtl/*" -match "*Bit extraction of var?0:0? requires 1 bit index, not 2 bits*"

// The state memories of the job stage have one row per stream of the build, so the reduced build
// reads only the low bits of the stream number carried into stage 3.
lint_off -rule UNUSEDSIGNAL -file "*rtl/strm/stg_strm_job.sv" -match "*'s3_stream'*"
