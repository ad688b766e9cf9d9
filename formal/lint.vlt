`verilator_config

// Each harness reads only the part of the shared package that its unit uses
lint_off -rule UNUSEDPARAM -file "*/rtl/dh_pkg.sv"

// The proofs take their first state from these initial values, and the designs are reset within it
lint_off -rule PROCASSINIT -file "*formal*_harness.sv"
