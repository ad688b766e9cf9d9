dh_sched.sv
