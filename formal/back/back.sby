[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 48

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top dh_back_harness dh_pkg.sv dh_ram_sp_abstract.sv dh_pktbuf_stream.sv dh_pktbuf.sv dh_out_prbs_pkg.sv dh_out.sv dh_back_props.sv dh_back_harness.sv
prep -top dh_back_harness
bmc: techmap
bmc: setundef -anyseq

[files]
../../build/formal/small_pkg/dh_pkg.sv
dh_ram_sp_abstract.sv
../../build/formal/back_rtl/dh_pktbuf_stream.sv
../../build/formal/back_rtl/dh_pktbuf.sv
../../rtl/out/dh_out_prbs_pkg.sv
../../build/formal/back_rtl/dh_out.sv
dh_back_props.sv
dh_back_harness.sv
