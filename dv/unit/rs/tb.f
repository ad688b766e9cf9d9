../../../rtl/dh_pkg.sv
-F ../../../rtl/rs/rs.f
tb_rs.sv
