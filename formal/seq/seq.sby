[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top dh_seq_harness dh_pkg.sv dh_seq_pkg.sv dh_seq.sv dh_slot_tokens.sv dh_iso_harness.sv dh_seq_iso_props.sv dh_seq_harness.sv
prep -top dh_seq_harness

[files]
../../rtl/dh_pkg.sv
../../rtl/ctrl/dh_seq_pkg.sv
../../rtl/ctrl/dh_seq.sv
../common/dh_slot_tokens.sv
../common/dh_iso_harness.sv
dh_seq_iso_props.sv
dh_seq_harness.sv
