// Isolation of one channel's tokens and posts between two copies of a stage that differ only in the other channel's input.
module dh_stage_iso_props
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int POST_W = 16,  // width of the stage's second post, such as the AGC gain
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CH_W-1:0] i_chan,  // channel whose input both copies share
    input logic a_tok_valid,
    input tok_t a_tok,
    input logic a_lock_valid,
    input lock_post_t a_lock,
    input logic a_post_valid,
    input chan_t a_post_chan,
    input logic [POST_W-1:0] a_post,
    input logic b_tok_valid,
    input tok_t b_tok,
    input logic b_lock_valid,
    input lock_post_t b_lock,
    input logic b_post_valid,
    input chan_t b_post_chan,
    input logic [POST_W-1:0] b_post
);

  logic a_own_tok;
  logic a_own_lock;
  logic b_own_lock;
  logic a_own_post;
  logic b_own_post;

  assign a_own_tok  = a_tok_valid && (a_tok.hdr.chan == chan_t'(i_chan));
  assign a_own_lock = a_lock_valid && (a_lock.chan == chan_t'(i_chan));
  assign b_own_lock = b_lock_valid && (b_lock.chan == chan_t'(i_chan));
  assign a_own_post = a_post_valid && (a_post_chan == chan_t'(i_chan));
  assign b_own_post = b_post_valid && (b_post_chan == chan_t'(i_chan));

  // Beats of both copies leave together, in the same slot positions. Their
  // epochs differ on the other channel.
  beat_hdr_t a_slot;
  beat_hdr_t b_slot;

  always_comb begin
    a_slot = a_tok.hdr;
    b_slot = b_tok.hdr;
    a_slot.epoch = '0;
    b_slot.epoch = '0;
  end

  // PROPERTIES OF ONE EXPRESSION
  a_beats_equal :
  assert property (@(posedge i_clk) !i_rst_n || ((a_tok_valid == b_tok_valid) && (!a_tok_valid || (a_slot == b_slot))));

  a_tokens_equal :
  assert property (@(posedge i_clk) !(i_rst_n && a_own_tok) || (a_tok == b_tok));

  a_locks_equal :
  assert property (@(posedge i_clk) !i_rst_n || ((a_own_lock == b_own_lock) && (!a_own_lock || (a_lock == b_lock))));

  a_posts_equal :
  assert property (@(posedge i_clk) !i_rst_n || ((a_own_post == b_own_post) && (!a_own_post || (a_post == b_post))));

  // CONCURRENT FORM
`ifndef FORMAL
  sa_tokens_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_own_tok |-> b_tok_valid && (b_tok == a_tok))
  else $error("dh_stage_iso_props: channel %0d token depends on the other channel", i_chan);

  sa_hold_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    a_own_tok && a_tok.hold |-> b_tok_valid && b_tok.hold)
  else $error("dh_stage_iso_props: channel %0d hold depends on the other channel", i_chan);

  sa_locks_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_own_lock |-> b_own_lock && (b_lock == a_lock))
  else $error("dh_stage_iso_props: channel %0d lock post depends on the other channel", i_chan);

  sa_posts_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_own_post |-> b_own_post && (b_post == a_post))
  else $error("dh_stage_iso_props: channel %0d post depends on the other channel", i_chan);
`endif

endmodule
