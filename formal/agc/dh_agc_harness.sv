// Two AGCs at two channels whose tokens and settings differ only on the other channel.
module dh_agc_harness
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CH_W-1:0] i_chan,

    input logic [NUM_CHANNELS-1:0] a_restart,
    input live_t [NUM_CHANNELS-1:0] a_live,
    input mode_t [NUM_CHANNELS-1:0] a_mode,
    input tune_t [NUM_CHANNELS-1:0] a_tune,
    input logic a_data_valid,  // content of the token of this cycle, if any
    input logic a_hold,
    input epoch_t a_epoch,
    input cplx_t a_data,

    input logic [NUM_CHANNELS-1:0] b_restart,
    input live_t [NUM_CHANNELS-1:0] b_live,
    input mode_t [NUM_CHANNELS-1:0] b_mode,
    input tune_t [NUM_CHANNELS-1:0] b_tune,
    input logic b_data_valid,
    input logic b_hold,
    input epoch_t b_epoch,
    input cplx_t b_data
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
    a_tok.hold = a_hold;
    a_tok.data = a_data_valid ? a_data : '0;
    b_tok = '0;
    b_tok.hdr = hdr;
    b_tok.hdr.epoch = b_epoch;
    b_tok.data_valid = b_data_valid;
    b_tok.hold = b_hold;
    b_tok.data = b_data_valid ? b_data : '0;
  end

  // COPIES
  logic a_out_valid;
  tok_t a_out;
  logic a_gain_valid;
  chan_t a_gain_chan;
  logic [15:0] a_gain;
  logic a_lock_valid;
  lock_post_t a_lock;
  logic b_out_valid;
  tok_t b_out;
  logic b_gain_valid;
  chan_t b_gain_chan;
  logic [15:0] b_gain;
  logic b_lock_valid;
  lock_post_t b_lock;

  dh_agc #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_agc_a (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (a_restart),
      .i_live      (a_live),
      .i_tok_valid (tok_valid),
      .i_tok       (a_tok),
      .o_tok_valid (a_out_valid),
      .o_tok       (a_out),
      .o_gain_valid(a_gain_valid),
      .o_gain_chan (a_gain_chan),
      .o_gain      (a_gain),
      .i_mode      (a_mode),
      .i_tune      (a_tune),
      .o_lock_valid(a_lock_valid),
      .o_lock      (a_lock)
  );

  dh_agc #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_agc_b (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (b_restart),
      .i_live      (b_live),
      .i_tok_valid (tok_valid),
      .i_tok       (b_tok),
      .o_tok_valid (b_out_valid),
      .o_tok       (b_out),
      .o_gain_valid(b_gain_valid),
      .o_gain_chan (b_gain_chan),
      .o_gain      (b_gain),
      .i_mode      (b_mode),
      .i_tune      (b_tune),
      .o_lock_valid(b_lock_valid),
      .o_lock      (b_lock)
  );

  // PROPERTIES
  dh_stage_iso_props #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .POST_W      (16)
  ) u_iso_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chan      (i_chan),
      .a_tok_valid (a_out_valid),
      .a_tok       (a_out),
      .a_lock_valid(a_lock_valid),
      .a_lock      (a_lock),
      .a_post_valid(a_gain_valid),
      .a_post_chan (a_gain_chan),
      .a_post      (a_gain),
      .b_tok_valid (b_out_valid),
      .b_tok       (b_out),
      .b_lock_valid(b_lock_valid),
      .b_lock      (b_lock),
      .b_post_valid(b_gain_valid),
      .b_post_chan (b_gain_chan),
      .b_post      (b_gain)
  );

  // Copy A's use of its context store
  dh_ctx_use_props #(
      .NUM_CHANNELS     (NUM_CHANNELS),
      .SWAP_DELAY       (0),
      .WORK_WRITE_DELAYS(16'h0008)
  ) u_ctx_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tok_valid   (tok_valid),
      .i_tok         (a_tok),
      .i_swap        (u_agc_a.u_ctx.i_swap),
      .i_swap_chan   (u_agc_a.u_ctx.i_swap_chan),
      .i_work_chan   (u_agc_a.u_ctx.o_work_chan),
      .i_work_we     (u_agc_a.u_ctx.i_work_we),
      .i_retired_open(u_agc_a.u_ctx.o_retired_open),
      .i_retired_we  (u_agc_a.u_ctx.i_retired_we)
  );

  // INPUT RULES
  // Both copies see the same restarts, settings and token content of the
  // tracked channel. The simulation testbench follows the same rules by
  // construction.
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  logic [CH_W-1:0] chan_r;
  logic hold_in_r = 1'b0;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    chan_r <= i_chan;
    if (tok_valid && (slot_chan == i_chan) && a_hold) hold_in_r <= 1'b1;
  end

  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
    if (past_valid_r) assume (i_chan == chan_r);
    assume (a_restart[i_chan] == b_restart[i_chan]);
    assume (a_live[i_chan] == b_live[i_chan]);
    assume (a_mode[i_chan] == b_mode[i_chan]);
    assume (a_tune[i_chan] == b_tune[i_chan]);
    if (slot_chan == i_chan) begin
      assume (a_data_valid == b_data_valid);
      assume (a_hold == b_hold);
      assume (a_epoch == b_epoch);
      assume (a_data == b_data);
    end
  end

`endif

  // REACHABILITY
  // The AGC's own hold on the tracked channel, as an assertion that must fail
`ifdef FORMAL_REACH
  r_hold_out :
  assert property (@(posedge i_clk)
    !(i_rst_n && a_out_valid && (a_out.hdr.chan == chan_t'(i_chan)) && a_out.hold && !hold_in_r));
`endif

endmodule
