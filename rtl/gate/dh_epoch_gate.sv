// Drops the sample of a token whose channel has restarted since the token left the scheduler.
module dh_epoch_gate
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input  tok_t                      i_tok,
    input  epoch_t [NUM_CHANNELS-1:0] i_epoch,
    input  logic   [NUM_CHANNELS-1:0] i_restart,
    output tok_t                      o_tok
);

  logic [CH_W-1:0] index;
  logic            current;

  // The epoch moves the cycle after the restart pulse, so the pulse itself also marks the channel stale
  assign index   = i_tok.hdr.chan[CH_W-1:0];
  assign current = (i_tok.hdr.epoch == i_epoch[index]) && !i_restart[index];

  always_comb begin
    o_tok = i_tok;
    o_tok.data_valid = i_tok.data_valid && current;
  end

endmodule
