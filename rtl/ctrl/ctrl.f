dh_ctrl_pkg.sv
dh_seq_pkg.sv
dh_seq.sv
dh_ctrl.sv
