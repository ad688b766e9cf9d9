[tasks]
iso
reach
ctx

[options]
iso: mode bmc
reach: mode bmc
iso: depth 6
reach: depth 110
reach: expect fail
ctx: mode prove
vcd off
reach: vcd_sim on

[engines]
iso: smtbmc bitwuzla
reach: abc bmc3
ctx: abc pdr

[script]
iso: read_slang -DFORMAL -DSYNTHESIS --top dh_agc_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_agc_tables_pkg.sv small/dh_agc_pkg.sv dh_agc.sv dh_slot_tokens.sv dh_iso_harness.sv dh_stage_iso_props.sv dh_ctx_use_props.sv dh_ctx_read_props.sv dh_agc_harness.sv
ctx: read_slang -DFORMAL -DSYNTHESIS --top dh_agc_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_agc_tables_pkg.sv dh_agc_pkg.sv dh_agc.sv dh_slot_tokens.sv dh_iso_harness.sv dh_stage_iso_props.sv dh_ctx_use_props.sv dh_ctx_read_props.sv dh_agc_harness.sv
reach: read_slang -DFORMAL -DFORMAL_REACH -DSYNTHESIS --top dh_agc_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_agc_tables_pkg.sv small/dh_agc_pkg.sv dh_agc.sv dh_slot_tokens.sv dh_iso_harness.sv dh_stage_iso_props.sv dh_ctx_use_props.sv dh_ctx_read_props.sv dh_agc_harness.sv
prep -top dh_agc_harness
reach: delete dh_agc_harness/t:$check dh_agc_harness/u_iso_props.* %i
ctx: delete dh_agc_harness/t:$check dh_agc_harness/u_iso_props.* %i
reach: delete dh_agc_harness/t:$check dh_agc_harness/u_ctx_props.* %i
reach: delete dh_agc_harness/t:$check dh_agc_harness/u_read_props.* %i
ctx: cutpoint w:*.o_rdata
ctx: opt_clean
reach: memory_map
ctx: memory_map
reach: techmap
ctx: techmap
reach: setundef -anyseq
ctx: setundef -anyseq

[files]
../../rtl/dh_pkg.sv
../../rtl/ram/dh_ram_macro_pkg.sv
../../rtl/ram/dh_ram_sp_tile.sv
../../rtl/ram/dh_ram_sp.sv
../../rtl/ram/models/fakeram7_64x256.sv
../../rtl/ram/models/dh_macro_sp_model.sv
../../rtl/ctx/dh_ctx.sv
../../rtl/common/dh_beat_pipe.sv
../../rtl/agc/dh_agc_tables_pkg.sv
../../rtl/agc/dh_agc_pkg.sv
small/dh_agc_pkg.sv ../../build/formal/small_agc/dh_agc_pkg.sv
../../rtl/agc/dh_agc.sv
../common/dh_slot_tokens.sv
../common/dh_iso_harness.sv
../common/dh_stage_iso_props.sv
../common/dh_ctx_use_props.sv
../common/dh_ctx_read_props.sv
dh_agc_harness.sv
