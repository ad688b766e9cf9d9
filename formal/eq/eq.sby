[tasks]
iso
write
read

[options]
iso: mode bmc
iso: depth 31
write: mode prove
read: mode prove
vcd off

[engines]
iso: smtbmc bitwuzla
write: abc pdr
read: abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS --top dh_eq_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_eq_pkg.sv dh_eq_ring_pkg.sv dh_eq_lanes.sv dh_eq_feedback.sv dh_eq_rotator.sv dh_eq_slicer.sv dh_eq_gain.sv dh_eq_level.sv dh_eq_phase.sv dh_eq_lock.sv dh_eq.sv dh_slot_tokens.sv dh_iso_harness.sv dh_eq_phase_iso_props.sv dh_eq_write_props.sv dh_ctx_read_props.sv dh_eq_harness.sv
prep -top dh_eq_harness
cutpoint dh_eq_harness/w:u_eq_a.loop_err dh_eq_harness/w:u_eq_a.loop_lock dh_eq_harness/w:u_eq_b.loop_err dh_eq_harness/w:u_eq_b.loop_lock
cutpoint dh_eq_harness/w:u_eq_?.tree dh_eq_harness/w:u_eq_?.delta dh_eq_harness/w:u_eq_?.fb_sum dh_eq_harness/w:u_eq_?.fb_write_taps dh_eq_harness/w:u_eq_?.z dh_eq_harness/w:u_eq_?.ff_err
write: delete dh_eq_harness/t:$check dh_eq_harness/u_iso_props.* %i
write: delete dh_eq_harness/t:$check dh_eq_harness/u_read_props.* %i
write: delete dh_eq_harness/t:$check dh_eq_harness/g_sym_read*.u_read_props.* %i
read: delete dh_eq_harness/t:$check dh_eq_harness/u_iso_props.* %i
read: delete dh_eq_harness/t:$check dh_eq_harness/u_write_props.* %i
iso: delete dh_eq_harness/t:$check dh_eq_harness/u_read_props.* %i
iso: delete dh_eq_harness/t:$check dh_eq_harness/g_sym_read*.u_read_props.* %i
write: cutpoint dh_eq_harness/w:u_eq_a.u_ctx.i_work_d dh_eq_harness/w:u_eq_a.u_ctx.i_retired_d
read: cutpoint dh_eq_harness/w:u_eq_a.u_ctx.i_work_d dh_eq_harness/w:u_eq_a.u_ctx.i_retired_d
opt_clean
setundef -anyseq

[files]
../../rtl/dh_pkg.sv
../../rtl/ram/dh_ram_macro_pkg.sv
../../rtl/ram/dh_ram_sp_tile.sv
../../rtl/ram/dh_ram_sp.sv
../../rtl/ram/models/fakeram7_64x256.sv
../../rtl/ram/models/dh_macro_sp_model.sv
../../rtl/ctx/dh_ctx.sv
../../rtl/common/dh_beat_pipe.sv
../../rtl/derot/dh_derot_table_pkg.sv
../../rtl/eq/dh_eq_pkg.sv
../../rtl/eq/dh_eq_ring_pkg.sv
../../rtl/eq/dh_eq_lanes.sv
../../rtl/eq/dh_eq_feedback.sv
../../rtl/eq/dh_eq_rotator.sv
../../rtl/eq/dh_eq_slicer.sv
../../rtl/eq/dh_eq_gain.sv
../../rtl/eq/dh_eq_level.sv
../../rtl/eq/dh_eq_phase.sv
../../rtl/eq/dh_eq_lock.sv
../../rtl/eq/dh_eq.sv
../common/dh_slot_tokens.sv
../common/dh_iso_harness.sv
../common/dh_ctx_read_props.sv
dh_eq_phase_iso_props.sv
dh_eq_write_props.sv
dh_eq_harness.sv
