-F ../../../rtl/dh_demod_sim.f
tb_fsync.sv
