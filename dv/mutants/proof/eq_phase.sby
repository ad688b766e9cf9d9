[tasks]
epoch prove
epoch_reach reach
run prove
run_reach reach
mean prove
mean_reach reach
settle prove
settle_reach reach

[options]
prove: mode prove
reach: mode bmc
reach: depth 30

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
epoch: read_slang -DFORMAL -DEPOCH -DSYNTHESIS --top dh_eq_phase_proof dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_eq_pkg.sv dh_eq_ring_pkg.sv dh_eq_lanes.sv dh_eq_feedback.sv dh_eq_rotator.sv dh_eq_slicer.sv dh_eq_gain.sv dh_eq_level.sv dh_eq_phase.sv dh_eq_lock.sv dh_eq.sv dh_slot_tokens.sv dh_eq_phase_proof.sv
epoch_reach: read_slang -DFORMAL -DEPOCH -DREACH -DSYNTHESIS --top dh_eq_phase_proof dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_eq_pkg.sv dh_eq_ring_pkg.sv dh_eq_lanes.sv dh_eq_feedback.sv dh_eq_rotator.sv dh_eq_slicer.sv dh_eq_gain.sv dh_eq_level.sv dh_eq_phase.sv dh_eq_lock.sv dh_eq.sv dh_slot_tokens.sv dh_eq_phase_proof.sv
run: read_slang -DFORMAL -DSYNTHESIS --top dh_eq_phase_proof dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_eq_pkg.sv dh_eq_ring_pkg.sv dh_eq_lanes.sv dh_eq_feedback.sv dh_eq_rotator.sv dh_eq_slicer.sv dh_eq_gain.sv dh_eq_level.sv dh_eq_phase.sv dh_eq_lock.sv dh_eq.sv dh_slot_tokens.sv dh_eq_phase_proof.sv
mean: read_slang -DFORMAL -DMEAN -DSYNTHESIS --top dh_eq_phase_proof dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_eq_pkg.sv dh_eq_ring_pkg.sv dh_eq_lanes.sv dh_eq_feedback.sv dh_eq_rotator.sv dh_eq_slicer.sv dh_eq_gain.sv dh_eq_level.sv dh_eq_phase.sv dh_eq_lock.sv dh_eq.sv dh_slot_tokens.sv dh_eq_phase_proof.sv
mean_reach: read_slang -DFORMAL -DMEAN -DREACH -DSYNTHESIS --top dh_eq_phase_proof dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_eq_pkg.sv dh_eq_ring_pkg.sv dh_eq_lanes.sv dh_eq_feedback.sv dh_eq_rotator.sv dh_eq_slicer.sv dh_eq_gain.sv dh_eq_level.sv dh_eq_phase.sv dh_eq_lock.sv dh_eq.sv dh_slot_tokens.sv dh_eq_phase_proof.sv
settle: read_slang -DFORMAL -DSETTLE -DSYNTHESIS --top dh_eq_phase_proof dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_eq_pkg.sv dh_eq_ring_pkg.sv dh_eq_lanes.sv dh_eq_feedback.sv dh_eq_rotator.sv dh_eq_slicer.sv dh_eq_gain.sv dh_eq_level.sv dh_eq_phase.sv dh_eq_lock.sv dh_eq.sv dh_slot_tokens.sv dh_eq_phase_proof.sv
settle_reach: read_slang -DFORMAL -DSETTLE -DREACH -DSYNTHESIS --top dh_eq_phase_proof dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_eq_pkg.sv dh_eq_ring_pkg.sv dh_eq_lanes.sv dh_eq_feedback.sv dh_eq_rotator.sv dh_eq_slicer.sv dh_eq_gain.sv dh_eq_level.sv dh_eq_phase.sv dh_eq_lock.sv dh_eq.sv dh_slot_tokens.sv dh_eq_phase_proof.sv
run_reach: read_slang -DFORMAL -DREACH -DSYNTHESIS --top dh_eq_phase_proof dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_eq_pkg.sv dh_eq_ring_pkg.sv dh_eq_lanes.sv dh_eq_feedback.sv dh_eq_rotator.sv dh_eq_slicer.sv dh_eq_gain.sv dh_eq_level.sv dh_eq_phase.sv dh_eq_lock.sv dh_eq.sv dh_slot_tokens.sv dh_eq_phase_proof.sv
prep -top dh_eq_phase_proof
cutpoint dh_eq_phase_proof/w:u_eq.loop_err dh_eq_phase_proof/w:u_eq.loop_lock
cutpoint dh_eq_phase_proof/w:u_eq.tree dh_eq_phase_proof/w:u_eq.delta dh_eq_phase_proof/w:u_eq.fb_sum dh_eq_phase_proof/w:u_eq.fb_write_taps dh_eq_phase_proof/w:u_eq.z dh_eq_phase_proof/w:u_eq.ff_err
cutpoint dh_eq_phase_proof/w:u_eq.u_ctx.i_work_d dh_eq_phase_proof/w:u_eq.u_ctx.i_retired_d
opt_clean
setundef -anyseq

[files]
../../../rtl/dh_pkg.sv
../../../rtl/ram/dh_ram_macro_pkg.sv
../../../rtl/ram/dh_ram_sp_tile.sv
../../../rtl/ram/dh_ram_sp.sv
../../../rtl/ram/models/fakeram7_64x256.sv
../../../rtl/ram/models/dh_macro_sp_model.sv
../../../rtl/ctx/dh_ctx.sv
../../../rtl/common/dh_beat_pipe.sv
../../../rtl/derot/dh_derot_table_pkg.sv
../../../rtl/eq/dh_eq_pkg.sv
../../../rtl/eq/dh_eq_ring_pkg.sv
../../../rtl/eq/dh_eq_lanes.sv
../../../rtl/eq/dh_eq_feedback.sv
../../../rtl/eq/dh_eq_rotator.sv
../../../rtl/eq/dh_eq_slicer.sv
../../../rtl/eq/dh_eq_gain.sv
../../../rtl/eq/dh_eq_level.sv
../../../rtl/eq/dh_eq_phase.sv
../../../rtl/eq/dh_eq_lock.sv
../../../rtl/eq/dh_eq.sv
../../../formal/common/dh_slot_tokens.sv
dh_eq_phase_proof.sv
