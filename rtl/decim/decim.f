dh_decim_pkg.sv
dh_decim.sv
