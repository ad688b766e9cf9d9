dh_fsync.sv
