dh_mf_srrc_pkg.sv
dh_mf.sv
