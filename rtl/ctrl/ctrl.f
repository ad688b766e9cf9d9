dh_ctrl_pkg.sv
dh_ctrl.sv
