`verilator_config
// =============================================================================
// coverage.vlt : simulator waivers of the coverage builds
// =============================================================================

// Line coverage puts a counter into every function, so a function called
// inside $past looks impure. The counters are the only side effect.
lint_off -rule SIDEEFFECT -file "*/nnq_cdc_mult.sv"
lint_off -rule SIDEEFFECT -file "*/nnq_cdc_output.sv"
