`verilator_config

// Each harness reads only the part of the shared package that its unit uses
lint_off -rule UNUSEDPARAM -file "*/rtl/dh_pkg.sv"

// The proofs take their first state from these initial values, and the designs are reset within it
lint_off -rule PROCASSINIT -file "*formal*_harness.sv"

// The proofs' stand-in for the RAM wrapper keeps the wrapper's module name
lint_off -rule DECLFILENAME -file "*dh_ram_sp_abstract.sv"
