-F ../../../rtl/dh_demod_sim.f
tb_ctrl_count.sv
tb_ctrl_apb.sv
