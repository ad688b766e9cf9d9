// Drops the sample of a token whose channel has restarted since the token left the scheduler.
module dh_epoch_gate
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input  tok_t                      i_tok,
    input  epoch_t [NUM_CHANNELS-1:0] i_epoch,
    input  logic   [NUM_CHANNELS-1:0] i_restart,
    output tok_t                      o_tok
);

  logic data_valid;

  // A sample is dropped by the same rule as a loop post
  dh_post_gate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rule (
      .i_valid     (i_tok.data_valid),
      .i_chan      (i_tok.hdr.chan),
      .i_post_epoch(i_tok.hdr.epoch),
      .i_epoch     (i_epoch),
      .i_restart   (i_restart),
      .o_valid     (data_valid)
  );

  // A dropped sample takes its on-time flag with it, so no stage completes a
  // symbol on it
  always_comb begin
    o_tok = i_tok;
    o_tok.data_valid = data_valid;
    o_tok.strobe = i_tok.strobe && data_valid;
  end

endmodule
