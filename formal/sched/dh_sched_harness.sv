// Two schedulers at two channels whose input differs only on the other channel.
module dh_sched_harness
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS),
    localparam int PACK_W = 2 * IN_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CH_W-1:0] i_chan,
    input logic [PACK_W-1:0] i_mark_a,
    input logic [PACK_W-1:0] i_mark_b,
    input logic a_s_tvalid,
    input logic [31:0] a_s_tdata,
    input logic [CH_W-1:0] a_s_tdest,
    input logic [NUM_CHANNELS-1:0] a_enable,
    input logic [NUM_CHANNELS-1:0] a_restart,
    input logic b_s_tvalid,
    input logic [31:0] b_s_tdata,
    input logic [CH_W-1:0] b_s_tdest,
    input logic [NUM_CHANNELS-1:0] b_enable,
    input logic [NUM_CHANNELS-1:0] b_restart
);

  // COPY A
  // FIFO error reports are left out because an underflow report of one channel
  // may wait behind an overflow report of the other.
  /* verilator lint_off UNUSEDSIGNAL */
  logic a_err_valid;
  chan_t a_err_chan;
  logic b_err_valid;
  chan_t b_err_chan;
  logic b_s_tready;  // copy A's ready stands for both
  /* verilator lint_on UNUSEDSIGNAL */
  logic a_s_tready;
  logic a_tok_valid;
  tok_t a_tok;
  epoch_t [NUM_CHANNELS-1:0] a_epoch;
  logic a_drop_valid;
  chan_t a_drop_chan;

  dh_sched #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sched_a (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_tvalid      (a_s_tvalid),
      .o_s_tready      (a_s_tready),
      .i_s_tdata       (a_s_tdata),
      .i_s_tdest       (a_s_tdest),
      .i_enable        (a_enable),
      .i_restart       (a_restart),
      .o_tok_valid     (a_tok_valid),
      .o_tok           (a_tok),
      .o_epoch         (a_epoch),
      .o_drop_valid    (a_drop_valid),
      .o_drop_chan     (a_drop_chan),
      .o_fifo_err_valid(a_err_valid),
      .o_fifo_err_chan (a_err_chan)
  );

  // COPY B
  logic b_tok_valid;
  tok_t b_tok;
  epoch_t [NUM_CHANNELS-1:0] b_epoch;
  logic b_drop_valid;
  chan_t b_drop_chan;

  dh_sched #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sched_b (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_tvalid      (b_s_tvalid),
      .o_s_tready      (b_s_tready),
      .i_s_tdata       (b_s_tdata),
      .i_s_tdest       (b_s_tdest),
      .i_enable        (b_enable),
      .i_restart       (b_restart),
      .o_tok_valid     (b_tok_valid),
      .o_tok           (b_tok),
      .o_epoch         (b_epoch),
      .o_drop_valid    (b_drop_valid),
      .o_drop_chan     (b_drop_chan),
      .o_fifo_err_valid(b_err_valid),
      .o_fifo_err_chan (b_err_chan)
  );

  // PROPERTIES
  dh_sched_props #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_props (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_chan     (i_chan),
      .i_mark_a   (i_mark_a),
      .i_mark_b   (i_mark_b),
      .i_s_tvalid (a_s_tvalid),
      .o_s_tready (a_s_tready),
      .i_s_tdata  (a_s_tdata),
      .o_tok_valid(a_tok_valid),
      .o_tok      (a_tok)
  );

  dh_sched_iso_props #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_iso_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chan      (i_chan),
      .a_tok_valid (a_tok_valid),
      .a_tok       (a_tok),
      .a_epoch     (a_epoch),
      .a_drop_valid(a_drop_valid),
      .a_drop_chan (a_drop_chan),
      .b_tok_valid (b_tok_valid),
      .b_tok       (b_tok),
      .b_epoch     (b_epoch),
      .b_drop_valid(b_drop_valid),
      .b_drop_chan (b_drop_chan)
  );

  // INPUT RULES
  // Both copies see the same beats of the tracked channel, and each marked
  // value is offered once, on the tracked channel, the first before the second.
  // The simulation testbench follows the same rules by construction.
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  logic [CH_W-1:0] chan_r;
  logic [PACK_W-1:0] mark_a_r;
  logic [PACK_W-1:0] mark_b_r;
  logic a_offered_r = 1'b0;
  logic b_offered_r = 1'b0;
  logic a_own;
  logic b_own;
  logic [PACK_W-1:0] a_sample;
  logic offer_a;
  logic offer_b;

  assign a_own = a_s_tvalid && (a_s_tdest == i_chan);
  assign b_own = b_s_tvalid && (b_s_tdest == i_chan);
  assign a_sample = {a_s_tdata[16+:IN_W], a_s_tdata[IN_W-1:0]};
  assign offer_a = a_s_tvalid && (a_sample == i_mark_a);
  assign offer_b = a_s_tvalid && (a_sample == i_mark_b);

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    chan_r <= i_chan;
    mark_a_r <= i_mark_a;
    mark_b_r <= i_mark_b;
    a_offered_r <= a_offered_r || offer_a;
    b_offered_r <= b_offered_r || offer_b;
  end

  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
    if (past_valid_r)
      assume ((i_chan == chan_r) && (i_mark_a == mark_a_r) && (i_mark_b == mark_b_r));
    assume (i_mark_a != i_mark_b);
    assume (a_own == b_own);
    if (a_own) assume (a_s_tdata == b_s_tdata);
    assume (a_enable[i_chan] == b_enable[i_chan]);
    assume (a_restart[i_chan] == b_restart[i_chan]);
    if (offer_a) assume ((a_s_tdest == i_chan) && !a_offered_r);
    if (offer_b) assume ((a_s_tdest == i_chan) && !b_offered_r && a_offered_r);
  end
`endif

endmodule
