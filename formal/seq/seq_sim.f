../../rtl/dh_pkg.sv
../../rtl/ctrl/dh_seq_pkg.sv
../../rtl/ctrl/dh_seq.sv
../common/dh_slot_tokens.sv
../common/dh_iso_harness.sv
dh_seq_iso_props.sv
dh_seq_harness.sv
dh_seq_sim.sv
