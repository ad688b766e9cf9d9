-F ../../rtl/dh_demod_sim.f
dh_tb_derot.sv
