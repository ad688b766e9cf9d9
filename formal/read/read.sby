[tasks]
decim
mf
interp
ted

[options]
mode prove
vcd off

[engines]
abc pdr

[script]
decim: read_slang -DFORMAL -DSYNTHESIS --top dh_decim_read_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram_256x64.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_decim_pkg.sv dh_decim.sv dh_slot_tokens.sv dh_free_tokens.sv dh_ctx_read_props.sv dh_decim_read_harness.sv
mf: read_slang -DFORMAL -DSYNTHESIS --top dh_mf_read_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv fakeram_512x8.sv dh_macro_sp_model.sv dh_ctx.sv dh_mf_srrc_pkg.sv dh_mf.sv dh_slot_tokens.sv dh_free_tokens.sv dh_ctx_read_props.sv dh_mf_read_harness.sv
interp: read_slang -DFORMAL -DSYNTHESIS --top dh_interp_read_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_interp_coef_pkg.sv dh_interp_pkg.sv dh_interp_weights.sv dh_interp.sv dh_slot_tokens.sv dh_free_tokens.sv dh_ctx_read_props.sv dh_interp_read_harness.sv
ted: read_slang -DFORMAL -DSYNTHESIS --top dh_ted_read_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv dh_ram_1r1w_tile.sv dh_ram_1r1w.sv fakeram7_128x64.sv fakeregfile_64x64.sv dh_macro_sp_model.sv dh_macro_1r1w_model.sv dh_ctx.sv dh_interp_coef_pkg.sv dh_interp_pkg.sv dh_ted_prefilter.sv dh_ted.sv dh_slot_tokens.sv dh_free_tokens.sv dh_ctx_read_props.sv dh_ted_read_harness.sv
prep
# The context and table RAMs carry data only. Their read data is cut free,
# which can only add behaviour, and the arrays leave the model.
cutpoint w:*.o_rdata
opt_clean
memory_map
setundef -anyseq

[files]
../../rtl/dh_pkg.sv
../../rtl/ram/dh_ram_macro_pkg.sv
../../rtl/ram/dh_ram_sp_tile.sv
../../rtl/ram/dh_ram_sp.sv
../../rtl/ram/dh_ram_1r1w_tile.sv
../../rtl/ram/dh_ram_1r1w.sv
../../rtl/ram/models/fakeram_256x64.sv
../../rtl/ram/models/fakeram7_64x256.sv
../../rtl/ram/models/fakeram_512x8.sv
../../rtl/ram/models/fakeram7_128x64.sv
../../rtl/ram/models/fakeregfile_64x64.sv
../../rtl/ram/models/dh_macro_sp_model.sv
../../rtl/ram/models/dh_macro_1r1w_model.sv
../../rtl/ctx/dh_ctx.sv
../../rtl/common/dh_beat_pipe.sv
../../rtl/decim/dh_decim_pkg.sv
../../rtl/decim/dh_decim.sv
../../rtl/mf/dh_mf_srrc_pkg.sv
../../rtl/mf/dh_mf.sv
../../rtl/interp/dh_interp_coef_pkg.sv
../../rtl/interp/dh_interp_pkg.sv
../../rtl/interp/dh_interp_weights.sv
../../rtl/interp/dh_interp.sv
../../rtl/interp/dh_ted_prefilter.sv
../../rtl/interp/dh_ted.sv
../common/dh_slot_tokens.sv
../common/dh_free_tokens.sv
../common/dh_ctx_read_props.sv
dh_decim_read_harness.sv
dh_mf_read_harness.sv
dh_interp_read_harness.sv
dh_ted_read_harness.sv
