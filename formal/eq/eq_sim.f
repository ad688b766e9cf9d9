../../rtl/dh_pkg.sv
-F ../../rtl/ram/ram.f
-F ../../rtl/ram/models/models.f
-F ../../rtl/ctx/ctx.f
../../rtl/common/dh_beat_pipe.sv
../../rtl/derot/dh_derot_table_pkg.sv
-F ../../rtl/eq/eq.f
../common/dh_slot_tokens.sv
../common/dh_iso_harness.sv
dh_eq_phase_iso_props.sv
dh_eq_write_props.sv
../common/dh_ctx_read_props.sv
dh_eq_harness.sv
dh_eq_sim.sv
