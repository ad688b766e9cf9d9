[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top dh_mailbox_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv fakeram7_64x256.sv dh_macro_sp_model.sv dh_ctx.sv dh_beat_pipe.sv dh_derot_table_pkg.sv dh_derot_pkg.sv dh_derot.sv dh_mailbox_props.sv dh_mailbox_harness.sv
prep -top dh_mailbox_harness
memory_map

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
dh_mailbox_props.sv
dh_mailbox_harness.sv
