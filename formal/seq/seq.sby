[tasks]
iso
cover

[options]
iso: mode bmc
cover: mode cover
depth 12

[engines]
iso: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top dh_seq_harness dh_pkg.sv dh_seq_pkg.sv dh_seq.sv dh_seq_iso_props.sv dh_seq_harness.sv
prep -top dh_seq_harness

[files]
../../rtl/dh_pkg.sv
../../build/formal/small_seq/dh_seq_pkg.sv
../../rtl/ctrl/dh_seq.sv
dh_seq_iso_props.sv
dh_seq_harness.sv
