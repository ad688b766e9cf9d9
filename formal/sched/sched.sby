[tasks]
order order bmc
iso iso bmc
iso_timing prove
cover

[options]
bmc: mode bmc
prove: mode prove
cover: mode cover
order: depth 36
iso: depth 40
cover: depth 30

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top dh_sched_harness dh_pkg.sv dh_ram_macro_pkg.sv dh_ram_1r1w_tile.sv dh_ram_1r1w.sv dh_sched.sv dh_sched_props.sv dh_sched_iso_props.sv dh_sched_harness.sv
prep -top dh_sched_harness
order: delete dh_sched_harness/t:$check dh_sched_harness/u_iso_props.* %i
iso: delete dh_sched_harness/t:$check dh_sched_harness/u_props.* %i
iso_timing: delete dh_sched_harness/t:$check dh_sched_harness/u_props.* %i
iso_timing: delete dh_sched_harness/u_iso_props.a_tokens_equal

[files]
../../build/formal/small_pkg/dh_pkg.sv
../../rtl/ram/dh_ram_macro_pkg.sv
../../rtl/ram/dh_ram_1r1w_tile.sv
../../rtl/ram/dh_ram_1r1w.sv
../../rtl/sched/dh_sched.sv
dh_sched_props.sv
dh_sched_iso_props.sv
dh_sched_harness.sv
