../../rtl/dh_pkg.sv
-F ../../rtl/ram/ram.f
-F ../../rtl/ram/models/models.f
-F ../../rtl/ctx/ctx.f
../../rtl/common/dh_beat_pipe.sv
-F ../../rtl/derot/derot.f
dh_mailbox_props.sv
dh_mailbox_harness.sv
dh_mailbox_sim.sv
