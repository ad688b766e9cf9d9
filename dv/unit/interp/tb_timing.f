-F rtl.f
tb_timing.sv
