// Drops a loop post or sample whose channel has restarted since it left the scheduler.
module dh_post_gate
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_valid,
    input chan_t i_chan,
    input epoch_t i_post_epoch,  // epoch of the symbol the post was computed from
    input epoch_t [NUM_CHANNELS-1:0] i_epoch,
    input logic [NUM_CHANNELS-1:0] i_restart,
    output logic o_valid
);

  logic [CH_W-1:0] index;
  logic            current;

  // Same rule as the token gate: the restart cycle itself is stale because the epoch moves a cycle later
  assign index   = i_chan[CH_W-1:0];
  assign current = (i_post_epoch == i_epoch[index]) && !i_restart[index];
  assign o_valid = i_valid && current;

  // ASSERTIONS
  // Case equality keeps the checks quiet while the inputs are still unknown after power-up.
`ifndef SYNTHESIS
  always_comb begin
    a_drop_only :
    assert final (o_valid !== 1'b1 || i_valid === 1'b1)
    else $error("dh_post_gate: post raised by the gate");

    a_stale_dropped :
    assert final (o_valid !== 1'b1 || i_restart[index] === 1'b0)
    else $error("dh_post_gate: post of channel %0d passed in its restart cycle", i_chan);
  end
`endif

endmodule
