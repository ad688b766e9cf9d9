../dh_pkg.sv
-F ../common/common.f
-F ../ram/ram.f
-F ../ctx/ctx.f
-F derot.f
