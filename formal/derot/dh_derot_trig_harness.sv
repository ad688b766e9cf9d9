// Derotator with free inputs and the rotation-factor checks bound inside it.
module dh_derot_trig_harness
  import dh_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic        [ 1:0] i_restart,
    input live_t       [ 1:0] i_live,
    input loopctl_t    [ 1:0] i_loopctl,
    input logic               i_tok_valid,
    input tok_t               i_tok,
    input logic               i_foff_valid,
    input chan_t              i_foff_chan,
    input logic signed [23:0] i_foff,
    input mode_t       [ 1:0] i_mode,
    input tune_t       [ 1:0] i_tune
);

  tok_t       tok;
  logic       tok_valid;
  logic       lock_valid;
  lock_post_t lock;

  dh_derot #(
      .NUM_CHANNELS(2)
  ) u_derot (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (i_restart),
      .i_live      (i_live),
      .i_loopctl   (i_loopctl),
      .i_tok_valid (i_tok_valid),
      .i_tok       (i_tok),
      .o_tok_valid (tok_valid),
      .o_tok       (tok),
      .i_foff_valid(i_foff_valid),
      .i_foff_chan (i_foff_chan),
      .i_foff      (i_foff),
      .i_mode      (i_mode),
      .i_tune      (i_tune),
      .o_lock_valid(lock_valid),
      .o_lock      (lock)
  );

  bind dh_derot dh_derot_trig_props #(
      .TRIG_W($bits(cos_r))
  ) u_trig_props (
      .i_clk(i_clk),
      .i_cos(cos_r),
      .i_sin(sin_r)
  );

endmodule
