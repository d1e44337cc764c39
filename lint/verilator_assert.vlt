`verilator_config

// Assertions read the reset in disable iff and $past, which counts as a synchronous use. The
// second lint pass, with SYNTHESIS defined, keeps this warning on for the logic itself.
lint_off -rule SYNCASYNCNET
