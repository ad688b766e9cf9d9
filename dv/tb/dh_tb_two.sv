// Two-channel build of the top-level testbench, the size of the formal proofs.
module dh_tb_two;

  dh_tb #(.NUM_CHANNELS(2)) u_tb ();

endmodule
