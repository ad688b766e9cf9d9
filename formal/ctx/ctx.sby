[tasks]
drain4
nodrain
tight

[options]
mode prove

[engines]
abc pdr

[script]
drain4: read_slang -DFORMAL -DSYNTHESIS --top dh_ctx_harness -G DRAIN_CYCLES=4 dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv dh_ctx.sv dh_ctx_props.sv dh_ctx_harness.sv
nodrain: read_slang -DFORMAL -DSYNTHESIS --top dh_ctx_harness -G DRAIN_CYCLES=0 dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv dh_ctx.sv dh_ctx_props.sv dh_ctx_harness.sv
tight: read_slang -DFORMAL -DSYNTHESIS --top dh_ctx_harness -G DRAIN_CYCLES=41 dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_sp_tile.sv dh_ram_sp.sv dh_ctx.sv dh_ctx_props.sv dh_ctx_harness.sv
prep -top dh_ctx_harness

[files]
../../rtl/dh_pkg.sv
../../rtl/ram/dh_ram_macro_pkg.sv
../../rtl/ram/dh_ram_sp_tile.sv
../../rtl/ram/dh_ram_sp.sv
../../rtl/ctx/dh_ctx.sv
dh_ctx_props.sv
dh_ctx_harness.sv
