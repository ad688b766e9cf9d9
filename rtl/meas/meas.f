dh_meas_mer.sv
dh_meas_capture.sv
