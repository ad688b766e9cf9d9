// States, time limits and counts of the acquisition sequencer.
package dh_seq_pkg;

  // Reset value of LOS_THRESH.FRAME_TIMEOUT
  localparam logic [15:0] FRAME_TIMEOUT_RESET = 16'd16;

endpackage
