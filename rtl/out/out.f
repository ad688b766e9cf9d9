dh_out_prbs_pkg.sv
dh_out.sv
