// Two sequencers at two channels whose input differs only on the other channel.
module dh_seq_harness
  import dh_pkg::*;
  import dh_seq_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CH_W-1:0] i_chan,

    input logic [NUM_CHANNELS-1:0] a_enable,
    input logic [NUM_CHANNELS-1:0] a_restart,
    input mode_t [NUM_CHANNELS-1:0] a_mode,
    input tune_t [NUM_CHANNELS-1:0] a_tune,
    input logic [NUM_CHANNELS-1:0] a_override,
    input loopctl_t [NUM_CHANNELS-1:0] a_loopctl_sw,
    input logic [SEQ_DETECTORS-1:0] a_post_valid,
    input lock_post_t [SEQ_DETECTORS-1:0] a_post,
    input lock_post_t a_eq_carrier,  // posted with the equalizer's post
    input logic [NUM_CHANNELS-1:0] a_frame_lock,
    input logic a_pkt_valid,
    input chan_t a_pkt_chan,
    input logic a_gain_valid,
    input chan_t a_gain_chan,
    input logic signed [SEQ_GAIN_W-1:0] a_gain,

    input logic [NUM_CHANNELS-1:0] b_enable,
    input logic [NUM_CHANNELS-1:0] b_restart,
    input mode_t [NUM_CHANNELS-1:0] b_mode,
    input tune_t [NUM_CHANNELS-1:0] b_tune,
    input logic [NUM_CHANNELS-1:0] b_override,
    input loopctl_t [NUM_CHANNELS-1:0] b_loopctl_sw,
    input logic [SEQ_DETECTORS-1:0] b_post_valid,
    input lock_post_t [SEQ_DETECTORS-1:0] b_post,
    input lock_post_t b_eq_carrier,
    input logic [NUM_CHANNELS-1:0] b_frame_lock,
    input logic b_pkt_valid,
    input chan_t b_pkt_chan,
    input logic b_gain_valid,
    input chan_t b_gain_chan,
    input logic signed [SEQ_GAIN_W-1:0] b_gain
);

  // COPY A
  loopctl_t       [NUM_CHANNELS-1:0]                  a_loopctl;
  lock_t          [NUM_CHANNELS-1:0]                  a_lock;
  logic           [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] a_state;
  logic           [NUM_CHANNELS-1:0]                  a_restart_req;
  restart_cause_e [NUM_CHANNELS-1:0]                  a_restart_cause;
  logic           [NUM_CHANNELS-1:0]                  a_los_wait;

  dh_seq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_seq_a (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (a_enable),
      .i_restart      (a_restart),
      .i_mode         (a_mode),
      .i_tune         (a_tune),
      .i_override     (a_override),
      .i_loopctl_sw   (a_loopctl_sw),
      .i_agc_valid    (a_post_valid[SEQ_DET_AGC]),
      .i_agc          (a_post[SEQ_DET_AGC]),
      .i_timing_valid (a_post_valid[SEQ_DET_TIMING]),
      .i_timing       (a_post[SEQ_DET_TIMING]),
      .i_carrier_valid(a_post_valid[SEQ_DET_CARRIER]),
      .i_carrier      (a_post[SEQ_DET_CARRIER]),
      .i_eq_valid     (a_post_valid[SEQ_DET_EQ]),
      .i_eq           (a_post[SEQ_DET_EQ]),
      .i_eq_carrier   (a_eq_carrier),
      .i_frame_lock   (a_frame_lock),
      .i_pkt_valid    (a_pkt_valid),
      .i_pkt_chan     (a_pkt_chan),
      .i_gain_valid   (a_gain_valid),
      .i_gain_chan    (a_gain_chan),
      .i_gain         (a_gain),
      .o_loopctl      (a_loopctl),
      .o_lock         (a_lock),
      .o_state        (a_state),
      .o_restart_req  (a_restart_req),
      .o_restart_cause(a_restart_cause),
      .o_los_wait     (a_los_wait)
  );

  // COPY B
  loopctl_t       [NUM_CHANNELS-1:0]                  b_loopctl;
  lock_t          [NUM_CHANNELS-1:0]                  b_lock;
  logic           [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] b_state;
  logic           [NUM_CHANNELS-1:0]                  b_restart_req;
  restart_cause_e [NUM_CHANNELS-1:0]                  b_restart_cause;
  logic           [NUM_CHANNELS-1:0]                  b_los_wait;

  dh_seq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_seq_b (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (b_enable),
      .i_restart      (b_restart),
      .i_mode         (b_mode),
      .i_tune         (b_tune),
      .i_override     (b_override),
      .i_loopctl_sw   (b_loopctl_sw),
      .i_agc_valid    (b_post_valid[SEQ_DET_AGC]),
      .i_agc          (b_post[SEQ_DET_AGC]),
      .i_timing_valid (b_post_valid[SEQ_DET_TIMING]),
      .i_timing       (b_post[SEQ_DET_TIMING]),
      .i_carrier_valid(b_post_valid[SEQ_DET_CARRIER]),
      .i_carrier      (b_post[SEQ_DET_CARRIER]),
      .i_eq_valid     (b_post_valid[SEQ_DET_EQ]),
      .i_eq           (b_post[SEQ_DET_EQ]),
      .i_eq_carrier   (b_eq_carrier),
      .i_frame_lock   (b_frame_lock),
      .i_pkt_valid    (b_pkt_valid),
      .i_pkt_chan     (b_pkt_chan),
      .i_gain_valid   (b_gain_valid),
      .i_gain_chan    (b_gain_chan),
      .i_gain         (b_gain),
      .o_loopctl      (b_loopctl),
      .o_lock         (b_lock),
      .o_state        (b_state),
      .o_restart_req  (b_restart_req),
      .o_restart_cause(b_restart_cause),
      .o_los_wait     (b_los_wait)
  );

  // PROPERTIES
  dh_seq_iso_props #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_iso_props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chan         (i_chan),
      .i_restart      (a_restart[i_chan]),
      .a_loopctl      (a_loopctl),
      .a_lock         (a_lock),
      .a_state        (a_state),
      .a_restart_req  (a_restart_req),
      .a_restart_cause(a_restart_cause),
      .a_los_wait     (a_los_wait),
      .b_loopctl      (b_loopctl),
      .b_lock         (b_lock),
      .b_state        (b_state),
      .b_restart_req  (b_restart_req),
      .b_restart_cause(b_restart_cause),
      .b_los_wait     (b_los_wait)
  );

  // INPUT RULES
  // Both copies see the same per-channel inputs, posts, packets and gain
  // posts of the tracked channel. Every channel number lies within the build.
  // The simulation testbench follows the same rules by construction.
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  logic [CH_W-1:0] chan_r;
  logic a_pkt_own;
  logic b_pkt_own;
  logic a_gain_own;
  logic b_gain_own;

  assign a_pkt_own  = a_pkt_valid && (a_pkt_chan == chan_t'(i_chan));
  assign b_pkt_own  = b_pkt_valid && (b_pkt_chan == chan_t'(i_chan));
  assign a_gain_own = a_gain_valid && (a_gain_chan == chan_t'(i_chan));
  assign b_gain_own = b_gain_valid && (b_gain_chan == chan_t'(i_chan));

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    chan_r <= i_chan;
  end

  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
    if (past_valid_r) assume (i_chan == chan_r);
    assume (a_enable[i_chan] == b_enable[i_chan]);
    assume (a_restart[i_chan] == b_restart[i_chan]);
    assume (a_mode[i_chan] == b_mode[i_chan]);
    assume (a_tune[i_chan] == b_tune[i_chan]);
    assume (a_override[i_chan] == b_override[i_chan]);
    assume (a_loopctl_sw[i_chan] == b_loopctl_sw[i_chan]);
    assume (a_frame_lock[i_chan] == b_frame_lock[i_chan]);
    assume (a_pkt_chan < NUM_CHANNELS);
    assume (b_pkt_chan < NUM_CHANNELS);
    assume (a_pkt_own == b_pkt_own);
    assume (a_gain_chan < NUM_CHANNELS);
    assume (b_gain_chan < NUM_CHANNELS);
    assume (a_gain_own == b_gain_own);
    if (a_gain_own) assume (a_gain == b_gain);
    for (int d = 0; d < SEQ_DETECTORS; d++) begin
      assume (a_post[d].chan < NUM_CHANNELS);
      assume (b_post[d].chan < NUM_CHANNELS);
      assume ((a_post_valid[d] && (a_post[d].chan == chan_t'(i_chan)))
          == (b_post_valid[d] && (b_post[d].chan == chan_t'(i_chan))));
      if (a_post_valid[d] && (a_post[d].chan == chan_t'(i_chan))) assume (a_post[d] == b_post[d]);
    end
    if (a_post_valid[SEQ_DET_EQ] && (a_post[SEQ_DET_EQ].chan == chan_t'(i_chan)))
      assume (a_eq_carrier == b_eq_carrier);
  end
`endif

endmodule
