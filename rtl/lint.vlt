`verilator_config

// The macro models take the PDK's pin names, which do not follow the house prefixes
lint_off -rule DECLFILENAME -file "*/rtl/ram/models/*"
