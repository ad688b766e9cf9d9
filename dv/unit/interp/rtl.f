../../../rtl/dh_pkg.sv
-F ../../../rtl/ram/ram.f
-F ../../../rtl/ram/models/models.f
-F ../../../rtl/ctx/ctx.f
-F ../../../rtl/interp/interp.f
