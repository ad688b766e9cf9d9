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

  // SHARED INPUTS
  localparam int SET_W = 1 + $bits(live_t) + $bits(mode_t) + $bits(tune_t);

  logic tok_valid;
  logic [CH_W-1:0] slot_chan;
  tok_t a_tok;
  tok_t b_tok;
  logic [NUM_CHANNELS-1:0][SET_W-1:0] a_set;
  logic [NUM_CHANNELS-1:0][SET_W-1:0] b_set;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      a_set[c] = {a_restart[c], a_live[c], a_mode[c], a_tune[c]};
      b_set[c] = {b_restart[c], b_live[c], b_mode[c], b_tune[c]};
    end
  end

  dh_iso_harness #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SET_W       (SET_W)
  ) u_inputs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chan      (i_chan),
      .a_set       (a_set),
      .b_set       (b_set),
      .a_post_valid(1'b0),
      .a_post_chan ('0),
      .a_post      (1'b0),
      .b_post_valid(1'b0),
      .b_post_chan ('0),
      .b_post      (1'b0),
      .a_data_valid(a_data_valid),
      .a_strobe    (1'b0),
      .a_hold      (a_hold),
      .a_epoch     (a_epoch),
      .a_data      (a_data),
      .b_data_valid(b_data_valid),
      .b_strobe    (1'b0),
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

  // Copy A's reads of its context store. Cycles 1 and 3 of every beat read
  // the working set, and the slot end update reads the retired set in the
  // eight cycles from cycle 4 of the slot's last beat.
  logic [7:0] a_update;

  assign a_update = u_agc_a.update_stage_r;

  dh_ctx_read_props #(
      .READS (10),
      .DELAYS({8'd11, 8'd10, 8'd9, 8'd8, 8'd7, 8'd6, 8'd5, 8'd4, 8'd3, 8'd1})
  ) u_read_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tok_valid   (tok_valid),
      .i_tok_chan    (a_tok.hdr.chan),
      .i_work_read   ({8'h00, u_agc_a.stage_valid_r[3], u_agc_a.stage_valid_r[1]}),
      .i_retired_read({a_update, 2'b00}),
      .i_work_we     (u_agc_a.u_ctx.i_work_we),
      .i_retired_we  (u_agc_a.u_ctx.i_retired_we),
      .i_work_chan   (u_agc_a.u_ctx.o_work_chan),
      .i_retired_chan(u_agc_a.u_ctx.o_retired_chan),
      .i_retired_open(u_agc_a.u_ctx.o_retired_open)
  );

  // Hold flags that came in on the tracked channel's tokens
`ifdef FORMAL
  logic hold_in_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (tok_valid && (slot_chan == i_chan) && a_hold) hold_in_r <= 1'b1;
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
