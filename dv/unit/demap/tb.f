../../../rtl/ram/dh_ram_macro_pkg.sv
../../../rtl/ram/dh_ram_sp.sv
../../../rtl/ram/dh_ram_sp_tile.sv
../../../rtl/ram/models/dh_macro_sp_model.sv
../../../rtl/ram/models/fakeram_512x8.sv
../../../rtl/demap/dh_demap.sv
tb_demap.sv
