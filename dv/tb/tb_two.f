-F tb.f
dh_tb_two.sv
