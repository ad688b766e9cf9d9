dh_ram_macro_pkg.sv
dh_ram_sp_tile.sv
dh_ram_sp.sv
dh_ram_1r1w_tile.sv
dh_ram_1r1w.sv
