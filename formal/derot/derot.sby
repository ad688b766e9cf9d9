[tasks]
trig
iso
ctx

[options]
trig: mode prove
ctx: mode prove
iso: mode bmc
iso: depth 10
vcd off

[engines]
trig: abc pdr
ctx: abc pdr
iso: smtbmc bitwuzla

[script]
trig: read_slang -DFORMAL -DSYNTHESIS --top dh_derot_trig_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_derot_pkg.sv dh_derot.sv dh_derot_trig_props.sv dh_derot_trig_harness.sv
trig: prep -top dh_derot_trig_harness
trig: memory_map
trig: setundef -init -zero
iso: read_slang -DFORMAL -DSYNTHESIS --top dh_derot_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_derot_pkg.sv dh_derot.sv dh_slot_tokens.sv dh_iso_harness.sv dh_stage_iso_props.sv dh_ctx_use_props.sv dh_ctx_read_props.sv dh_derot_harness.sv
ctx: read_slang -DFORMAL -DSYNTHESIS --top dh_derot_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_derot_pkg.sv dh_derot.sv dh_slot_tokens.sv dh_iso_harness.sv dh_stage_iso_props.sv dh_ctx_use_props.sv dh_ctx_read_props.sv dh_derot_harness.sv
iso: prep -top dh_derot_harness
ctx: prep -top dh_derot_harness
ctx: delete dh_derot_harness/t:$check dh_derot_harness/u_iso_props.* %i
ctx: cutpoint w:*.o_rdata
ctx: opt_clean
ctx: memory_map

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
../../rtl/derot/dh_derot_pkg.sv
../../rtl/derot/dh_derot.sv
dh_derot_trig_props.sv
dh_derot_trig_harness.sv
../common/dh_slot_tokens.sv
../common/dh_iso_harness.sv
../common/dh_stage_iso_props.sv
../common/dh_ctx_use_props.sv
../common/dh_ctx_read_props.sv
dh_derot_harness.sv
