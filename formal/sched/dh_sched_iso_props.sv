// Isolation of one channel's tokens between two schedulers that differ only in the other channel's input.
module dh_sched_iso_props
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CH_W-1:0] i_chan,  // channel whose input both copies share
    input logic a_tok_valid,
    input tok_t a_tok,
    input epoch_t [NUM_CHANNELS-1:0] a_epoch,
    input logic a_drop_valid,
    input chan_t a_drop_chan,
    input logic b_tok_valid,
    input tok_t b_tok,
    input epoch_t [NUM_CHANNELS-1:0] b_epoch,
    input logic b_drop_valid,
    input chan_t b_drop_chan
);

  logic   a_own;
  logic   a_drop_own;
  logic   b_drop_own;
  epoch_t a_own_epoch;
  epoch_t b_own_epoch;

  assign a_own = a_tok_valid && (a_tok.hdr.chan == chan_t'(i_chan));
  assign a_drop_own = a_drop_valid && (a_drop_chan == chan_t'(i_chan));
  assign b_drop_own = b_drop_valid && (b_drop_chan == chan_t'(i_chan));
  assign a_own_epoch = a_epoch[i_chan];
  assign b_own_epoch = b_epoch[i_chan];

  // PROPERTIES OF ONE EXPRESSION
  a_beats_equal :
  assert property (@(posedge i_clk)
    !i_rst_n || ((a_tok_valid == b_tok_valid) && (!a_tok_valid || (a_tok.hdr.chan == b_tok.hdr.chan))));

  a_tokens_equal :
  assert property (@(posedge i_clk) !(i_rst_n && a_own) || (a_tok == b_tok));

  a_epoch_equal :
  assert property (@(posedge i_clk) !i_rst_n || (a_own_epoch == b_own_epoch));

  a_drops_equal :
  assert property (@(posedge i_clk) !i_rst_n || (a_drop_own == b_drop_own));

  // CONCURRENT FORM
`ifndef FORMAL
  sa_tokens_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    a_own |-> b_tok_valid && (b_tok == a_tok))
  else $error("dh_sched_iso_props: channel %0d token depends on the other channel", i_chan);

  sa_drops_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_drop_own |-> b_drop_own)
  else $error("dh_sched_iso_props: channel %0d drop depends on the other channel", i_chan);

  sa_epoch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      a_own_epoch
  ) |-> $changed(
      b_own_epoch
  ))
  else $error("dh_sched_iso_props: channel %0d epoch depends on the other channel", i_chan);
`endif

endmodule
