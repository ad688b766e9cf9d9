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

  // SHARED INPUTS
  // Every detector post, the packet and the gain post carry a channel. The
  // phase loop's carrier verdict travels with the equalizer's post.
  localparam int SET_W = 2 + $bits(mode_t) + $bits(tune_t) + 1 + $bits(loopctl_t) + 1;
  localparam int POSTS = SEQ_DETECTORS + 2;
  localparam int POST_W = (2 * $bits(
      lock_post_t
  ) > SEQ_GAIN_W) ? 2 * $bits(
      lock_post_t
  ) : SEQ_GAIN_W;
  localparam int PKT = SEQ_DETECTORS;
  localparam int GAIN = SEQ_DETECTORS + 1;

  logic [NUM_CHANNELS-1:0][SET_W-1:0] a_set;
  logic [NUM_CHANNELS-1:0][SET_W-1:0] b_set;
  logic [POSTS-1:0] a_any_valid;
  logic [POSTS-1:0] b_any_valid;
  chan_t [POSTS-1:0] a_any_chan;
  chan_t [POSTS-1:0] b_any_chan;
  logic [POSTS-1:0][POST_W-1:0] a_any;
  logic [POSTS-1:0][POST_W-1:0] b_any;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      a_set[c] = {
        a_enable[c],
        a_restart[c],
        a_mode[c],
        a_tune[c],
        a_override[c],
        a_loopctl_sw[c],
        a_frame_lock[c]
      };
      b_set[c] = {
        b_enable[c],
        b_restart[c],
        b_mode[c],
        b_tune[c],
        b_override[c],
        b_loopctl_sw[c],
        b_frame_lock[c]
      };
    end
    for (int d = 0; d < SEQ_DETECTORS; d++) begin
      a_any_valid[d] = a_post_valid[d];
      b_any_valid[d] = b_post_valid[d];
      a_any_chan[d] = a_post[d].chan;
      b_any_chan[d] = b_post[d].chan;
      a_any[d] = POST_W'(a_post[d]);
      b_any[d] = POST_W'(b_post[d]);
    end
    a_any[SEQ_DET_EQ] = POST_W'({a_eq_carrier, a_post[SEQ_DET_EQ]});
    b_any[SEQ_DET_EQ] = POST_W'({b_eq_carrier, b_post[SEQ_DET_EQ]});
    a_any_valid[PKT] = a_pkt_valid;
    b_any_valid[PKT] = b_pkt_valid;
    a_any_chan[PKT] = a_pkt_chan;
    b_any_chan[PKT] = b_pkt_chan;
    a_any[PKT] = '0;
    b_any[PKT] = '0;
    a_any_valid[GAIN] = a_gain_valid;
    b_any_valid[GAIN] = b_gain_valid;
    a_any_chan[GAIN] = a_gain_chan;
    b_any_chan[GAIN] = b_gain_chan;
    a_any[GAIN] = POST_W'(a_gain);
    b_any[GAIN] = POST_W'(b_gain);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic tok_valid;
  logic [CH_W-1:0] slot_chan;
  tok_t a_tok;
  tok_t b_tok;
  /* verilator lint_on UNUSEDSIGNAL */

  dh_iso_harness #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SET_W       (SET_W),
      .POSTS       (POSTS),
      .POST_W      (POST_W)
  ) u_inputs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chan      (i_chan),
      .a_set       (a_set),
      .b_set       (b_set),
      .a_post_valid(a_any_valid),
      .a_post_chan (a_any_chan),
      .a_post      (a_any),
      .b_post_valid(b_any_valid),
      .b_post_chan (b_any_chan),
      .b_post      (b_any),
      .a_data_valid(1'b0),
      .a_strobe    (1'b0),
      .a_hold      (1'b0),
      .a_epoch     ('0),
      .a_data      ('0),
      .b_data_valid(1'b0),
      .b_strobe    (1'b0),
      .b_hold      (1'b0),
      .b_epoch     ('0),
      .b_data      ('0),
      .o_tok_valid (tok_valid),
      .o_slot_chan (slot_chan),
      .o_a_tok     (a_tok),
      .o_b_tok     (b_tok)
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

`ifdef FORMAL
  // STRENGTHENING INVARIANT
  // The whole state of the tracked channel is the same in both copies, and
  // so are the shared registers where the channel reads them: the post
  // verdicts while a post of the channel waits, the gain and its difference
  // while a gain post of the channel waits, and the frame tick. No count or
  // threshold of the package enters it, so the induction holds at the
  // shipped post counts.
  logic [NUM_CHANNELS-1:0] same_state;
  logic [NUM_CHANNELS-1:0] same_inputs;
  logic same_shared;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_same
    assign same_state[c] =
        (u_seq_a.g_chan[c].run_r == u_seq_b.g_chan[c].run_r)
        && (u_seq_a.g_chan[c].far_count_r == u_seq_b.g_chan[c].far_count_r)
        && (u_seq_a.g_chan[c].loop_seen_r == u_seq_b.g_chan[c].loop_seen_r)
        && (u_seq_a.g_chan[c].det_lock_r == u_seq_b.g_chan[c].det_lock_r)
        && (u_seq_a.g_chan[c].frame_r == u_seq_b.g_chan[c].frame_r)
        && (u_seq_a.g_chan[c].ts_r == u_seq_b.g_chan[c].ts_r)
        && (u_seq_a.g_chan[c].state_r == u_seq_b.g_chan[c].state_r)
        && (u_seq_a.g_chan[c].timer_r == u_seq_b.g_chan[c].timer_r)
        && (u_seq_a.g_chan[c].request_r == u_seq_b.g_chan[c].request_r)
        && (u_seq_a.g_chan[c].cause_r == u_seq_b.g_chan[c].cause_r)
        && (u_seq_a.g_chan[c].pending_r == u_seq_b.g_chan[c].pending_r)
        && (u_seq_a.g_chan[c].held_r == u_seq_b.g_chan[c].held_r)
        && (u_seq_a.g_chan[c].held_valid_r == u_seq_b.g_chan[c].held_valid_r)
        && (u_seq_a.g_chan[c].held_synced_r == u_seq_b.g_chan[c].held_synced_r)
        && (u_seq_a.g_chan[c].over_r == u_seq_b.g_chan[c].over_r)
        && (u_seq_a.g_chan[c].wait_r == u_seq_b.g_chan[c].wait_r);

    always_comb begin
      same_inputs[c] = (u_seq_a.hit_r[c] == u_seq_b.hit_r[c])
          && (u_seq_a.pkt_r[c] == u_seq_b.pkt_r[c])
          && (u_seq_a.frame_in_r[c] == u_seq_b.frame_in_r[c])
          && (u_seq_a.gain_hit_r[c] == u_seq_b.gain_hit_r[c])
          && (u_seq_a.diff_hit_r[c] == u_seq_b.diff_hit_r[c]);
      for (int d = 0; d < SEQ_DETECTORS; d++) begin
        if (u_seq_a.hit_r[c][d]) begin
          same_inputs[c] = same_inputs[c] && (u_seq_a.good_r[d] == u_seq_b.good_r[d])
              && (u_seq_a.bad_r[d] == u_seq_b.bad_r[d]);
        end
      end
      if (u_seq_a.hit_r[c][SEQ_DET_EQ]) begin
        same_inputs[c] = same_inputs[c] && (u_seq_a.loop_good_r == u_seq_b.loop_good_r)
            && (u_seq_a.loop_bad_r == u_seq_b.loop_bad_r);
      end
      if (u_seq_a.gain_hit_r[c]) begin
        same_inputs[c] = same_inputs[c] && (u_seq_a.gain_r == u_seq_b.gain_r)
            && (u_seq_a.gain_chan_r == CH_W'(c)) && (u_seq_b.gain_chan_r == CH_W'(c));
      end
      if (u_seq_a.diff_hit_r[c]) begin
        same_inputs[c] = same_inputs[c] && (u_seq_a.diff_r == u_seq_b.diff_r);
      end
    end
  end

  assign same_shared = (u_seq_a.frame_count_r == u_seq_b.frame_count_r)
      && (u_seq_a.tick_r == u_seq_b.tick_r) && (u_seq_a.slew_count_r == u_seq_b.slew_count_r)
      && (u_seq_a.slew_r == u_seq_b.slew_r);

  a_tracked_state_equal :
  assert property (@(posedge i_clk) !u_inputs.past_valid_r || same_state[i_chan]);

  a_tracked_inputs_equal :
  assert property (@(posedge i_clk) !u_inputs.past_valid_r || same_inputs[i_chan]);

  a_shared_equal :
  assert property (@(posedge i_clk) !u_inputs.past_valid_r || same_shared);
`endif

endmodule
