module tb_sched_n2;
  dh_sched_tb #(.NUM_CHANNELS(2)) u_tb ();
endmodule

module tb_sched_n8;
  dh_sched_tb #(.NUM_CHANNELS(8)) u_tb ();
endmodule

module tb_ctx_n2;
  dh_ctx_tb #(.NUM_CHANNELS(2)) u_tb ();
endmodule

module tb_ctx_n8;
  dh_ctx_tb #(.NUM_CHANNELS(8)) u_tb ();
endmodule
