dh_interp_coef_pkg.sv
dh_interp_pkg.sv
dh_interp_weights.sv
dh_interp.sv
dh_ted_prefilter.sv
dh_ted.sv
