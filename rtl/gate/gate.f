dh_epoch_gate.sv
dh_post_gate.sv
