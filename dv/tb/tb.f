-F ../../rtl/dh_demod_sim.f
dh_tb_pkg.sv
dh_tb_source.sv
dh_tb_sink.sv
dh_tb_apb.sv
dh_tb_trace.sv
dh_tb_regs.sv
dh_tb_stage.sv
dh_tb_acq.sv
dh_tb_path_probe.sv
dh_tb_restart_probe.sv
dh_tb_lock_probe.sv
dh_tb.sv
