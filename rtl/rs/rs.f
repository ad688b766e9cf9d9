dh_rs_pkg.sv
dh_rs_syndrome.sv
dh_rs_keyeq.sv
dh_rs_chien.sv
dh_rs_out.sv
dh_rs.sv
