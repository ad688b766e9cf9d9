dh_derot_table_pkg.sv
dh_derot_pkg.sv
dh_derot.sv
