-F ../../rtl/dh_demod_sim.f
dh_tb_eq_gear.sv
