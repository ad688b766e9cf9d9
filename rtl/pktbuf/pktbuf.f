dh_pktbuf_stream.sv
dh_pktbuf.sv
