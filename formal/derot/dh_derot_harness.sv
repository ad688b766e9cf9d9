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

  // SHARED INPUTS
  localparam int SET_W = 1 + $bits(live_t) + $bits(loopctl_t) + $bits(mode_t) + $bits(tune_t);

  logic tok_valid;
  logic [CH_W-1:0] slot_chan;  // read by the simulation testbench
  tok_t a_tok;
  tok_t b_tok;
  logic [NUM_CHANNELS-1:0][SET_W-1:0] a_set;
  logic [NUM_CHANNELS-1:0][SET_W-1:0] b_set;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      a_set[c] = {a_restart[c], a_live[c], a_loopctl[c], a_mode[c], a_tune[c]};
      b_set[c] = {b_restart[c], b_live[c], b_loopctl[c], b_mode[c], b_tune[c]};
    end
  end

  dh_iso_harness #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SET_W       (SET_W),
      .POSTS       (1),
      .POST_W      (FOFF_W),
      .STROBE      (1)
  ) u_inputs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chan      (i_chan),
      .a_set       (a_set),
      .b_set       (b_set),
      .a_post_valid(a_foff_valid),
      .a_post_chan (a_foff_chan),
      .a_post      (a_foff),
      .b_post_valid(b_foff_valid),
      .b_post_chan (b_foff_chan),
      .b_post      (b_foff),
      .a_data_valid(a_data_valid),
      .a_strobe    (a_strobe),
      .a_hold      (a_hold),
      .a_epoch     (a_epoch),
      .a_data      (a_data),
      .b_data_valid(b_data_valid),
      .b_strobe    (b_strobe),
      .b_hold      (b_hold),
      .b_epoch     (b_epoch),
      .b_data      (b_data),
      .o_tok_valid (tok_valid),
      .o_slot_chan (slot_chan),
      .o_a_tok     (a_tok),
      .o_b_tok     (b_tok)
  );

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

  // Copy A's reads of its context store. Cycles 2 and 3 of every beat read
  // the working set, and so do cycles 1, 6, 12 and 13 of the slot's first
  // beat. Cycles 13 and 15 of its last beat read the retired set.
  logic [15:1] a_valid;
  logic [15:1] a_first;
  logic [15:1] a_last;

  always_comb begin
    for (int k = 1; k <= 15; k++) begin
      a_valid[k] = u_derot_a.stage_valid_r[k];
      a_first[k] = a_valid[k] && u_derot_a.stage_tok_r[k].hdr.first;
      a_last[k]  = a_valid[k] && u_derot_a.stage_tok_r[k].hdr.last;
    end
  end

  dh_ctx_read_props #(
      .READS (8),
      .DELAYS({8'd15, 8'd13, 8'd13, 8'd12, 8'd6, 8'd3, 8'd2, 8'd1})
  ) u_read_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tok_valid(tok_valid),
      .i_tok_chan(a_tok.hdr.chan),
      .i_work_read({
        2'b00, a_first[13], a_first[12], a_first[6], a_valid[3], a_valid[2], a_first[1]
      }),
      .i_retired_read({a_last[15], a_last[13], 6'b000000}),
      .i_work_we(u_derot_a.u_ctx.i_work_we),
      .i_retired_we(u_derot_a.u_ctx.i_retired_we),
      .i_work_chan(u_derot_a.u_ctx.o_work_chan),
      .i_retired_chan(u_derot_a.u_ctx.o_retired_chan),
      .i_retired_open(u_derot_a.u_ctx.o_retired_open)
  );

endmodule
