../../rtl/dh_pkg.sv
-F ../../rtl/ram/ram.f
-F ../../rtl/ram/models/models.f
-F ../../rtl/sched/sched.f
dh_sched_props.sv
dh_sched_iso_props.sv
dh_sched_harness.sv
dh_sched_sim.sv
