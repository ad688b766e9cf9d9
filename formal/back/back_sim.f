../../rtl/dh_pkg.sv
-F ../../rtl/ram/ram.f
-F ../../rtl/ram/models/models.f
-F ../../rtl/pktbuf/pktbuf.f
-F ../../rtl/out/out.f
dh_back_props.sv
dh_back_harness.sv
dh_back_sim.sv
