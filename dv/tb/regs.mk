# Top-level runs of dh_tb_sw_regs.c
