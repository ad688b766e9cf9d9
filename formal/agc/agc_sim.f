../../rtl/dh_pkg.sv
-F ../../rtl/ram/ram.f
-F ../../rtl/ram/models/models.f
-F ../../rtl/ctx/ctx.f
../../rtl/common/dh_beat_pipe.sv
-F ../../rtl/agc/agc.f
../common/dh_slot_tokens.sv
../common/dh_iso_harness.sv
../common/dh_stage_iso_props.sv
../common/dh_ctx_use_props.sv
../common/dh_ctx_read_props.sv
dh_agc_harness.sv
dh_agc_sim.sv
