dh_ctrl_pkg.sv
dh_seq_pkg.sv
dh_seq.sv
dh_ctrl_regs.sv
dh_ctrl_status.sv
dh_ctrl_count.sv
dh_ctrl.sv
