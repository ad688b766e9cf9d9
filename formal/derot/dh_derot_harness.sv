// Two derotators at two channels whose tokens, posts and settings differ only on the other channel.
module dh_derot_harness
  import dh_pkg::*;
  import dh_derot_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CH_W-1:0] i_chan,

    input logic [NUM_CHANNELS-1:0] a_restart,
    input live_t [NUM_CHANNELS-1:0] a_live,
    input loopctl_t [NUM_CHANNELS-1:0] a_loopctl,
    input mode_t [NUM_CHANNELS-1:0] a_mode,
    input tune_t [NUM_CHANNELS-1:0] a_tune,
    input logic a_data_valid,  // content of the token of this cycle, if any
    input logic a_strobe,
    input logic a_hold,
    input epoch_t a_epoch,
    input cplx_t a_data,
    input logic a_foff_valid,
    input chan_t a_foff_chan,
    input logic signed [FOFF_W-1:0] a_foff,

    input logic [NUM_CHANNELS-1:0] b_restart,
    input live_t [NUM_CHANNELS-1:0] b_live,
    input loopctl_t [NUM_CHANNELS-1:0] b_loopctl,
    input mode_t [NUM_CHANNELS-1:0] b_mode,
    input tune_t [NUM_CHANNELS-1:0] b_tune,
    input logic b_data_valid,
    input logic b_strobe,
    input logic b_hold,
    input epoch_t b_epoch,
    input cplx_t b_data,
    input logic b_foff_valid,
    input chan_t b_foff_chan,
    input logic signed [FOFF_W-1:0] b_foff
);

  // TOKEN TIMING
  logic tok_valid;
  beat_hdr_t hdr;
  logic [CH_W-1:0] slot_chan;
  tok_t a_tok;
  tok_t b_tok;

  dh_slot_tokens #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_tokens (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_tok_valid(tok_valid),
      .o_hdr      (hdr),
      .o_slot_chan(slot_chan)
  );

  always_comb begin
    a_tok = '0;
    a_tok.hdr = hdr;
    a_tok.hdr.epoch = a_epoch;
    a_tok.data_valid = a_data_valid;
    a_tok.strobe = a_data_valid && a_strobe;
    a_tok.hold = a_hold;
    a_tok.data = a_data_valid ? a_data : '0;
    b_tok = '0;
    b_tok.hdr = hdr;
    b_tok.hdr.epoch = b_epoch;
    b_tok.data_valid = b_data_valid;
    b_tok.strobe = b_data_valid && b_strobe;
    b_tok.hold = b_hold;
    b_tok.data = b_data_valid ? b_data : '0;
  end

  // COPIES
  logic a_out_valid;
  tok_t a_out;
  logic a_lock_valid;
  lock_post_t a_lock;
  logic b_out_valid;
  tok_t b_out;
  logic b_lock_valid;
  lock_post_t b_lock;

  dh_derot #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_derot_a (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (a_restart),
      .i_live      (a_live),
      .i_loopctl   (a_loopctl),
      .i_tok_valid (tok_valid),
      .i_tok       (a_tok),
      .o_tok_valid (a_out_valid),
      .o_tok       (a_out),
      .i_foff_valid(a_foff_valid),
      .i_foff_chan (a_foff_chan),
      .i_foff      (a_foff),
      .i_mode      (a_mode),
      .i_tune      (a_tune),
      .o_lock_valid(a_lock_valid),
      .o_lock      (a_lock)
  );

  dh_derot #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_derot_b (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (b_restart),
      .i_live      (b_live),
      .i_loopctl   (b_loopctl),
      .i_tok_valid (tok_valid),
      .i_tok       (b_tok),
      .o_tok_valid (b_out_valid),
      .o_tok       (b_out),
      .i_foff_valid(b_foff_valid),
      .i_foff_chan (b_foff_chan),
      .i_foff      (b_foff),
      .i_mode      (b_mode),
      .i_tune      (b_tune),
      .o_lock_valid(b_lock_valid),
      .o_lock      (b_lock)
  );

  // PROPERTIES
  // The stage has no second post.
  dh_stage_iso_props #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .POST_W      (1)
  ) u_iso_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chan      (i_chan),
      .a_tok_valid (a_out_valid),
      .a_tok       (a_out),
      .a_lock_valid(a_lock_valid),
      .a_lock      (a_lock),
      .a_post_valid(1'b0),
      .a_post_chan ('0),
      .a_post      (1'b0),
      .b_tok_valid (b_out_valid),
      .b_tok       (b_out),
      .b_lock_valid(b_lock_valid),
      .b_lock      (b_lock),
      .b_post_valid(1'b0),
      .b_post_chan ('0),
      .b_post      (1'b0)
  );

  // Copy A's use of its context store
  dh_ctx_use_props #(
      .NUM_CHANNELS     (NUM_CHANNELS),
      .SWAP_DELAY       (0),
      .WORK_WRITE_DELAYS(16'h000a)
  ) u_ctx_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tok_valid   (tok_valid),
      .i_tok         (a_tok),
      .i_swap        (u_derot_a.u_ctx.i_swap),
      .i_swap_chan   (u_derot_a.u_ctx.i_swap_chan),
      .i_work_chan   (u_derot_a.u_ctx.o_work_chan),
      .i_work_we     (u_derot_a.u_ctx.i_work_we),
      .i_retired_open(u_derot_a.u_ctx.o_retired_open),
      .i_retired_we  (u_derot_a.u_ctx.i_retired_we)
  );

  // INPUT RULES
  // Both copies see the same restarts, settings, token content and frequency
  // posts of the tracked channel. The simulation testbench follows the same
  // rules by construction.
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  logic [CH_W-1:0] chan_r;
  logic a_foff_own;
  logic b_foff_own;

  assign a_foff_own = a_foff_valid && (a_foff_chan == chan_t'(i_chan));
  assign b_foff_own = b_foff_valid && (b_foff_chan == chan_t'(i_chan));

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    chan_r <= i_chan;
  end

  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
    if (past_valid_r) assume (i_chan == chan_r);
    assume (a_restart[i_chan] == b_restart[i_chan]);
    assume (a_live[i_chan] == b_live[i_chan]);
    assume (a_loopctl[i_chan] == b_loopctl[i_chan]);
    assume (a_mode[i_chan] == b_mode[i_chan]);
    assume (a_tune[i_chan] == b_tune[i_chan]);
    assume (a_foff_chan < NUM_CHANNELS);
    assume (b_foff_chan < NUM_CHANNELS);
    assume (a_foff_own == b_foff_own);
    if (a_foff_own) assume (a_foff == b_foff);
    if (slot_chan == i_chan) begin
      assume (a_data_valid == b_data_valid);
      assume (a_strobe == b_strobe);
      assume (a_hold == b_hold);
      assume (a_epoch == b_epoch);
      assume (a_data == b_data);
    end
  end
`endif

endmodule
