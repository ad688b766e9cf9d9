dh_eq_pkg.sv
dh_eq_ring_pkg.sv
dh_eq_lanes.sv
dh_eq_feedback.sv
dh_eq_rotator.sv
dh_eq_slicer.sv
dh_eq_phase.sv
dh_eq_lock.sv
dh_eq_gain.sv
dh_eq_level.sv
dh_eq.sv
