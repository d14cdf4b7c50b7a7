`verilator_config
// Package constants serve every build and unit, and each build uses a subset
lint_off -rule UNUSEDPARAM -file "*/nnq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/nnq_cdc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/nnq_cdc_sin_pkg.sv"
