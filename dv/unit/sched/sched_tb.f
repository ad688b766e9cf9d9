../../../rtl/dh_pkg.sv
-F ../../../rtl/ram/ram.f
-F ../../../rtl/ram/models/models.f
-F ../../../rtl/ctx/ctx.f
-F ../../../rtl/sched/sched.f
dh_sched_tb.sv
ctx_stage.sv
dh_ctx_tb.sv
tb_tops.sv
