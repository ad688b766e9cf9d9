dh_agc_tables_pkg.sv
dh_agc_pkg.sv
dh_agc.sv
