`verilator_config
// The unit is linted without the rest of the design, which reads these
lint_off -rule UNUSEDPARAM -file "*/nnq_pkg.sv"
