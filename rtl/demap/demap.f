dh_demap.sv
