// Digital AGC with a log-domain gain loop toward a per-channel power setpoint.
module dh_agc
  import dh_pkg::*;
  import dh_agc_pkg::*;
  import dh_agc_tables_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [NUM_CHANNELS-1:0] i_restart,
    input live_t [NUM_CHANNELS-1:0] i_live,

    input logic i_tok_valid,
    input tok_t i_tok,

    output logic o_tok_valid,
    output tok_t o_tok,

    output logic         o_gain_valid,
    output chan_t        o_gain_chan,
    output logic  [15:0] o_gain
);

  localparam int LAT = 4;
  localparam int DRAIN = 3;
  localparam int CH_W = $clog2(NUM_CHANNELS);

  // log2 of an unsigned value, 10 fraction bits; zero gives zero
  function automatic logic signed [LOG_W-1:0] log2_of(logic [PSUM_W-1:0] value);
    int lead;
    logic [5:0] mant;
    lead = 0;
    for (int b = 0; b < PSUM_W; b++) begin
      if (value[b]) lead = b;
    end
    mant = 6'((value << (PSUM_W - 1 - lead)) >> (PSUM_W - 7));
    return LOG_W'(lead <<< LOG_FRAC) + LOG_W'(LOG2_FRAC[mant]);
  endfunction

  // CONTEXT STORE
  agc_ctx_t work;
  agc_ctx_t work_d;
  agc_ctx_t retired;
  agc_ctx_t retired_d;
  logic     work_we;
  logic     retired_we;
  logic     retired_open;
  chan_t    work_chan;
  chan_t    retired_chan;
  logic     swap;

  assign swap = i_tok_valid && i_tok.hdr.first;

  dh_ctx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (CTX_W),
      .WORD_W      (CTX_W),
      .DRAIN_CYCLES(DRAIN),
      .RESET_CTX   ('0),
      .MACRO       ("auto")
  ) u_ctx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_swap        (swap),
      .i_swap_chan   (i_tok.hdr.chan),
      .i_restart     (i_restart),
      .o_work_chan   (work_chan),
      .o_work        (work),
      .i_work_we     (work_we),
      .i_work_d      (work_d),
      .o_retired_chan(retired_chan),
      .o_retired_open(retired_open),
      .o_retired     (retired),
      .i_retired_we  (retired_we),
      .i_retired_d   (retired_d)
  );

  // BEAT PIPELINE
  logic [LAT-1:1] stage_valid;
  tok_t [LAT-1:1] stage_tok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LAT-2:1], i_tok_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_tok <= {stage_tok[LAT-2:1], i_tok};
  end

  logic sample3;

  assign sample3 = stage_valid[3] && stage_tok[3].data_valid;

  // GAIN DECODE
  // The slot's gain is read in cycle 1; it changes only between slots.
  logic signed [       3:0] gain_int;
  logic        [       5:0] gain_frac;
  logic        [MANT_W-1:0] mant_r;
  logic        [       4:0] shift_r;
  logic signed [POST_W-1:0] post_r;

  assign gain_int  = work.gain[GAIN_W-1-:4];
  assign gain_frac = work.gain[GAIN_FRAC-1-:6];

  always_ff @(posedge i_clk) begin
    if (stage_valid[1]) begin
      mant_r  <= MANT_W'(EXP2_MANT[gain_frac]);
      shift_r <= 5'(14 - int'(gain_int));
      post_r  <= work.gain[GAIN_W-1-:POST_W];
    end
  end

  // SHARED MULTIPLIERS
  // Cycle 1 squares the sample for the power sum, cycle 2 applies the gain.
  logic signed [  SAMPLE_W-1:0] mul_a_re;
  logic signed [  SAMPLE_W-1:0] mul_a_im;
  logic signed [    MANT_W-1:0] mul_b_re;
  logic signed [    MANT_W-1:0] mul_b_im;
  logic signed [    PROD_W-1:0] prod_re;
  logic signed [    PROD_W-1:0] prod_im;
  logic        [SAMPLE_W*2-1:0] power_r;

  always_comb begin
    mul_a_re = stage_tok[2].data.re;
    mul_a_im = stage_tok[2].data.im;
    mul_b_re = $signed(mant_r);
    mul_b_im = $signed(mant_r);
    if (stage_valid[1]) begin
      mul_a_re = stage_tok[1].data.re;
      mul_a_im = stage_tok[1].data.im;
      mul_b_re = stage_tok[1].data.re;
      mul_b_im = stage_tok[1].data.im;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_re <= mul_a_re * mul_b_re;
    prod_im <= mul_a_im * mul_b_im;
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[2]) begin
      power_r <= (SAMPLE_W * 2)'(prod_re) + (SAMPLE_W * 2)'(prod_im);
    end
  end

  // GAIN OUTPUT
  function automatic logic signed [SAMPLE_W-1:0] scale(logic signed [PROD_W-1:0] product,
                                                       logic [4:0] shift);
    logic signed [PROD_W:0] rounded;
    rounded = (PROD_W + 1)'(product) + ((PROD_W + 1)'(1) <<< (shift - 5'd1));
    rounded = rounded >>> shift;
    if (rounded > (PROD_W + 1)'(32767)) begin
      return 16'sd32767;
    end
    if (rounded < -(PROD_W + 1)'(32768)) begin
      return -16'sd32768;
    end
    return SAMPLE_W'(rounded);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tok_valid  <= 1'b0;
      o_gain_valid <= 1'b0;
    end else begin
      o_tok_valid  <= stage_valid[3];
      o_gain_valid <= stage_valid[3] && stage_tok[3].hdr.last;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tok       <= stage_tok[3];
    o_tok.data  <= '0;
    o_gain_chan <= stage_tok[3].hdr.chan;
    o_gain      <= post_r;
    if (sample3) begin
      o_tok.data.re <= scale(prod_re, shift_r);
      o_tok.data.im <= scale(prod_im, shift_r);
    end
  end

  // POWER SUM
  // Cycle 3 adds the sample's power. In the last beat this is the swap cycle,
  // so the write lands in the outgoing context.
  agc_ctx_t summed;

  always_comb begin
    summed       = work;
    summed.psum  = work.psum + PSUM_W'(power_r);
    summed.count = work.count + COUNT_W'(1);
  end

  // GAIN UPDATE
  // Runs on the retired set in the three cycles after the slot's last beat,
  // once the window holds at least WINDOW samples.
  localparam int STEP_W = GAIN_W + 8;
  localparam logic signed [STEP_W-1:0] GAIN_MAX = (STEP_W'(1) <<< (GAIN_W - 1)) - STEP_W'(1);
  localparam logic signed [STEP_W-1:0] GAIN_MIN = -(STEP_W'(1) <<< (GAIN_W - 1));

  logic                     last4;
  logic                     update5;
  logic                     update6;
  logic signed [ LOG_W-1:0] log_set_r;
  logic signed [ LOG_W-1:0] log_count_r;
  logic signed [ LOG_W-1:0] log_sum_r;
  logic signed [ LOG_W-1:0] error_r;
  logic        [       3:0] loop_shift_r;
  logic        [       3:0] step_shift;
  logic signed [STEP_W-1:0] gain_sum;
  agc_ctx_t                 updated;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last4   <= 1'b0;
      update5 <= 1'b0;
      update6 <= 1'b0;
    end else begin
      last4   <= stage_valid[3] && stage_tok[3].hdr.last;
      update5 <= last4 && (retired.count >= COUNT_W'(WINDOW));
      update6 <= update5;
    end
  end

  always_ff @(posedge i_clk) begin
    if (last4) begin
      log_sum_r <= log2_of(retired.psum);
      log_count_r <= log2_of(PSUM_W'(retired.count));
      log_set_r <= log2_of(
          PSUM_W'(i_live[retired_chan[CH_W-1:0]].agc_setpoint)
      ) + LOG_W'(SETPOINT_LOG2_UNIT <<< LOG_FRAC);
      loop_shift_r <= i_live[retired_chan[CH_W-1:0]].agc_shift;
    end
    if (update5) begin
      error_r <= log_set_r - (log_sum_r - log_count_r
                              + LOG_W'(retired.gain >>> (GAIN_FRAC - LOG_FRAC - 1)));
    end
  end

  // Errors of 6 dB or more take the whole step at once to catch level steps
  always_comb begin
    step_shift = loop_shift_r;
    if (error_r >= LOG_W'(FAST_ERROR) || error_r <= -LOG_W'(FAST_ERROR)) begin
      step_shift = 4'd0;
    end
    gain_sum = STEP_W'(retired.gain)
        + ((STEP_W'(error_r) <<< (GAIN_FRAC - LOG_FRAC - 1)) >>> step_shift);
    updated = retired;
    updated.psum = '0;
    updated.count = '0;
    if (gain_sum > GAIN_MAX) begin
      updated.gain = GAIN_W'(GAIN_MAX);
    end else if (gain_sum < GAIN_MIN) begin
      updated.gain = GAIN_W'(GAIN_MIN);
    end else begin
      updated.gain = GAIN_W'(gain_sum);
    end
  end

  assign work_we    = sample3;
  assign work_d     = summed;
  assign retired_we = update6;
  assign retired_d  = updated;

  // ASSERTIONS
  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tok_valid |=> !i_tok_valid ##1 !i_tok_valid);

  a_work_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample3 |-> work_chan == stage_tok[3].hdr.chan);

  a_update_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last4 || update5 || update6 |-> retired_open);

  a_window_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample3 |-> work.count < COUNT_W'(2 * WINDOW - 1));

endmodule
