../../../rtl/dh_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/ram/ram.f
-F ../../../rtl/ram/models/models.f
-F ../../../rtl/ctx/ctx.f
../../../rtl/derot/dh_derot_table_pkg.sv
-F ../../../rtl/eq/eq.f
tb_eq.sv
