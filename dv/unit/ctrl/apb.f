-F ../../../rtl/dh_demod_sim.f
tb_ctrl_apb.sv
