../../rtl/dh_pkg.sv
-F ../../rtl/ram/ram.f
-F ../../rtl/ram/models/models.f
-F ../../rtl/ctx/ctx.f
dh_ctx_props.sv
dh_ctx_harness.sv
dh_ctx_sim.sv
