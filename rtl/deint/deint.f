dh_deint.sv
