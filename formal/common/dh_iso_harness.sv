// Inputs of two copies of a unit that agree on a tracked channel and differ freely on the others.
module dh_iso_harness
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int SET_W = 1,  // per-channel settings of one copy, packed
    parameter int POSTS = 1,  // channel-tagged inputs such as lock or frequency posts
    parameter int POST_W = 1,
    parameter int STROBE = 0,  // 0: none, 1: free, 2: each channel alternates on-time and midpoint
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CH_W-1:0] i_chan,

    input logic [NUM_CHANNELS-1:0][SET_W-1:0] a_set,
    input logic [NUM_CHANNELS-1:0][SET_W-1:0] b_set,
    input logic [POSTS-1:0] a_post_valid,
    input chan_t [POSTS-1:0] a_post_chan,
    input logic [POSTS-1:0][POST_W-1:0] a_post,
    input logic [POSTS-1:0] b_post_valid,
    input chan_t [POSTS-1:0] b_post_chan,
    input logic [POSTS-1:0][POST_W-1:0] b_post,

    // content of the token of this cycle, if any
    input logic   a_data_valid,
    input logic   a_strobe,
    input logic   a_hold,
    input epoch_t a_epoch,
    input cplx_t  a_data,
    input logic   b_data_valid,
    input logic   b_strobe,
    input logic   b_hold,
    input epoch_t b_epoch,
    input cplx_t  b_data,

    output logic            o_tok_valid,
    output logic [CH_W-1:0] o_slot_chan,
    output tok_t            o_a_tok,
    output tok_t            o_b_tok
);

  // TOKEN TIMING
  // The same slots in both copies, in the scheduler's order from reset
  beat_hdr_t hdr;

  dh_slot_tokens #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_tokens (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_tok_valid(o_tok_valid),
      .o_hdr      (hdr),
      .o_slot_chan(o_slot_chan)
  );

  logic [NUM_CHANNELS-1:0] a_on_time_r;
  logic [NUM_CHANNELS-1:0] b_on_time_r;
  logic a_strobe_use;
  logic b_strobe_use;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_on_time_r <= '1;
      b_on_time_r <= '1;
    end else if (o_tok_valid) begin
      if (a_data_valid) a_on_time_r[o_slot_chan] <= !a_on_time_r[o_slot_chan];
      if (b_data_valid) b_on_time_r[o_slot_chan] <= !b_on_time_r[o_slot_chan];
    end
  end

  always_comb begin
    unique case (STROBE)
      1: begin
        a_strobe_use = a_strobe;
        b_strobe_use = b_strobe;
      end
      2: begin
        a_strobe_use = a_on_time_r[o_slot_chan];
        b_strobe_use = b_on_time_r[o_slot_chan];
      end
      default: begin
        a_strobe_use = 1'b0;
        b_strobe_use = 1'b0;
      end
    endcase
  end

  always_comb begin
    o_a_tok = '0;
    o_a_tok.hdr = hdr;
    o_a_tok.hdr.epoch = a_epoch;
    o_a_tok.data_valid = a_data_valid;
    o_a_tok.strobe = a_data_valid && a_strobe_use;
    o_a_tok.hold = a_hold;
    o_a_tok.data = a_data_valid ? a_data : '0;
    o_b_tok = '0;
    o_b_tok.hdr = hdr;
    o_b_tok.hdr.epoch = b_epoch;
    o_b_tok.data_valid = b_data_valid;
    o_b_tok.strobe = b_data_valid && b_strobe_use;
    o_b_tok.hold = b_hold;
    o_b_tok.data = b_data_valid ? b_data : '0;
  end

  // INPUT RULES
  // A reset first, then a fixed tracked channel. Both copies see the same
  // settings, token content and posts of that channel, and every posted
  // channel lies within the build. The simulation testbenches follow the
  // same rules by construction.
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  logic [CH_W-1:0] chan_r;
  logic [POSTS-1:0] a_post_own;
  logic [POSTS-1:0] b_post_own;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    chan_r <= i_chan;
  end

  always_comb begin
    for (int p = 0; p < POSTS; p++) begin
      a_post_own[p] = a_post_valid[p] && (a_post_chan[p] == chan_t'(i_chan));
      b_post_own[p] = b_post_valid[p] && (b_post_chan[p] == chan_t'(i_chan));
    end
  end

  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
    if (past_valid_r) assume (i_chan == chan_r);
    assume (a_set[i_chan] == b_set[i_chan]);
    for (int p = 0; p < POSTS; p++) begin
      assume (a_post_chan[p] < NUM_CHANNELS);
      assume (b_post_chan[p] < NUM_CHANNELS);
      assume (a_post_own[p] == b_post_own[p]);
      if (a_post_own[p]) assume (a_post[p] == b_post[p]);
    end
    if (o_slot_chan == i_chan) begin
      assume (a_data_valid == b_data_valid);
      assume (a_strobe == b_strobe);
      assume (a_hold == b_hold);
      assume (a_epoch == b_epoch);
      assume (a_data == b_data);
    end
  end
`endif

endmodule
