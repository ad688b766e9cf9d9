// Isolation of one channel's sequencer outputs between two sequencers that differ only in the other channel's input.
module dh_seq_iso_props
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CH_W-1:0] i_chan,  // channel whose input both copies share
    input logic i_restart,  // restart pulse of that channel
    input loopctl_t [NUM_CHANNELS-1:0] a_loopctl,
    input lock_t [NUM_CHANNELS-1:0] a_lock,
    input logic [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] a_state,
    input logic [NUM_CHANNELS-1:0] a_restart_req,
    input restart_cause_e [NUM_CHANNELS-1:0] a_restart_cause,
    input logic [NUM_CHANNELS-1:0] a_los_wait,
    input loopctl_t [NUM_CHANNELS-1:0] b_loopctl,
    input lock_t [NUM_CHANNELS-1:0] b_lock,
    input logic [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] b_state,
    input logic [NUM_CHANNELS-1:0] b_restart_req,
    input restart_cause_e [NUM_CHANNELS-1:0] b_restart_cause,
    input logic [NUM_CHANNELS-1:0] b_los_wait
);

  logic a_request;
  logic b_request;
  logic a_waits;
  logic b_waits;

  assign a_request = a_restart_req[i_chan];
  assign b_request = b_restart_req[i_chan];
  assign a_waits   = a_los_wait[i_chan];
  assign b_waits   = b_los_wait[i_chan];

  // PROPERTIES OF ONE EXPRESSION
  a_loopctl_equal :
  assert property (@(posedge i_clk) !i_rst_n || (a_loopctl[i_chan] == b_loopctl[i_chan]));

  a_lock_equal :
  assert property (@(posedge i_clk) !i_rst_n || (a_lock[i_chan] == b_lock[i_chan]));

  a_state_equal :
  assert property (@(posedge i_clk) !i_rst_n || (a_state[i_chan] == b_state[i_chan]));

  a_request_equal :
  assert property (@(posedge i_clk)
    !i_rst_n || ((a_request == b_request) && (!a_request || (a_restart_cause[i_chan] == b_restart_cause[i_chan]))));

  a_los_wait_equal :
  assert property (@(posedge i_clk) !i_rst_n || (a_waits == b_waits));

  // Both ends of the wait are reachable in the tracked channel, the end
  // without a restart or a stop
  logic waited_r;
  logic restart_r;

  always_ff @(posedge i_clk) begin
    restart_r <= i_restart;
    if (!i_rst_n) waited_r <= 1'b0;
    else if (a_waits) waited_r <= 1'b1;
  end

  c_los_wait_entered :
  cover property (@(posedge i_clk) i_rst_n && a_waits);

  c_los_wait_left :
  cover property (@(posedge i_clk)
    i_rst_n && waited_r && !a_waits && !restart_r && (a_state[i_chan] != '0));

  // CONCURRENT FORM
`ifndef FORMAL
  sa_wait_starts_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(a_waits) |-> $rose(b_waits))
  else $error("dh_seq_iso_props: channel %0d LOS wait began in one copy only", i_chan);

  sa_wait_ends_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(a_waits) |-> $fell(b_waits))
  else $error("dh_seq_iso_props: channel %0d LOS wait ended in one copy only", i_chan);

  sa_wait_holds_agc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    a_waits |-> b_waits && (b_state[i_chan] == a_state[i_chan]) && (b_lock[i_chan] == a_lock[i_chan]))
  else
    $error(
        "dh_seq_iso_props: channel %0d state in the LOS wait depends on the other channel", i_chan
    );

  sa_request_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    a_request |-> b_request && (b_restart_cause[i_chan] == a_restart_cause[i_chan]))
  else $error("dh_seq_iso_props: channel %0d restart request depends on the other channel", i_chan);

  sa_controls_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      a_loopctl[i_chan]
  ) || $changed(
      a_state[i_chan]
  ) |-> (b_loopctl[i_chan] == a_loopctl[i_chan]) && (b_state[i_chan] == a_state[i_chan]))
  else $error("dh_seq_iso_props: channel %0d loop controls depend on the other channel", i_chan);
`endif

endmodule
