+define+DH_DUT=dh_tb_gate
-F tb.f
dh_tb_gate.sv
