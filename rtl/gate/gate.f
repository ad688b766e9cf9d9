dh_epoch_gate.sv
