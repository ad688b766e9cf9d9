dh_beat_pipe.sv
