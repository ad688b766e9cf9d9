// Derotator at two channels with free tokens, posts and restarts, and its mailbox checked against the model.
module dh_mailbox_harness
  import dh_pkg::*;
  import dh_derot_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CHANNELS-1:0] i_restart,
    input live_t [NUM_CHANNELS-1:0] i_live,
    input loopctl_t [NUM_CHANNELS-1:0] i_loopctl,
    input logic i_tok_valid,
    input tok_t i_tok,
    input logic i_foff_valid,
    input chan_t i_foff_chan,
    input logic signed [FOFF_W-1:0] i_foff,
    input mode_t [NUM_CHANNELS-1:0] i_mode,
    input tune_t [NUM_CHANNELS-1:0] i_tune
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic       tok_valid;
  tok_t       tok;
  logic       lock_valid;
  lock_post_t lock;
  /* verilator lint_on UNUSEDSIGNAL */

  dh_derot #(
      .NUM_CHANNELS(NUM_CHANNELS)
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

  // MAILBOX REGISTERS
  logic signed [NUM_CHANNELS-1:0][OFFLOAD_W-1:0] sum;
  logic [NUM_CHANNELS-1:0][OFFLOAD_COUNT_W-1:0] count;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_mailbox
    assign sum[c]   = u_derot.offload_r[c];
    assign count[c] = u_derot.offload_count_r[c];
  end

  dh_mailbox_props #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FOFF_W      (FOFF_W),
      .SUM_W       (OFFLOAD_W),
      .COUNT_W     (OFFLOAD_COUNT_W)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (i_restart),
      .i_tok_valid (i_tok_valid),
      .i_tok       (i_tok),
      .i_foff_valid(i_foff_valid),
      .i_foff_chan (i_foff_chan),
      .i_foff      (i_foff),
      .i_sum       (sum),
      .i_count     (count)
  );

  // INPUT RULES
  // Tokens and posts name a channel of the build, at most one post a cycle.
`ifdef FORMAL
  logic past_valid_r = 1'b0;

  always_ff @(posedge i_clk) past_valid_r <= 1'b1;

  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
    assume (i_foff_chan < NUM_CHANNELS);
    assume (i_tok.hdr.chan < NUM_CHANNELS);
  end
`endif

endmodule
