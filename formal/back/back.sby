[tasks]
bmc
reach

[options]
mode bmc
depth 48
reach: expect fail
reach: vcd_sim on

[engines]
abc bmc3

[script]
bmc: read_slang -DFORMAL -DSYNTHESIS --top dh_back_harness dh_pkg.sv dh_ram_sp_abstract.sv dh_pktbuf_stream.sv dh_pktbuf.sv dh_out_prbs_pkg.sv dh_out.sv dh_back_props.sv dh_back_harness.sv
reach: read_slang -DFORMAL -DFORMAL_REACH -DSYNTHESIS --top dh_back_harness dh_pkg.sv dh_ram_sp_abstract.sv dh_pktbuf_stream.sv dh_pktbuf.sv dh_out_prbs_pkg.sv dh_out.sv dh_back_props.sv dh_back_harness.sv
prep -top dh_back_harness
reach: delete dh_back_harness/t:$check dh_back_harness/u_props.* %i dh_back_harness/u_props.r_packet_out %d
techmap
setundef -anyseq

[files]
../../build/formal/small_pkg/dh_pkg.sv
dh_ram_sp_abstract.sv
../../build/formal/back_rtl/dh_pktbuf_stream.sv
../../build/formal/back_rtl/dh_pktbuf.sv
../../rtl/out/dh_out_prbs_pkg.sv
../../build/formal/back_rtl/dh_out.sv
dh_back_props.sv
dh_back_harness.sv
