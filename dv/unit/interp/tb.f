-F rtl.f
tb_interp.sv
