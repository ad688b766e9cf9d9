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
    output logic  [15:0] o_gain,

    // MODE AND TUNING
    /* verilator lint_off UNUSEDSIGNAL */
    input mode_t [NUM_CHANNELS-1:0] i_mode,
    input tune_t [NUM_CHANNELS-1:0] i_tune,
    /* verilator lint_on UNUSEDSIGNAL */

    // LOCK DETECTOR
    output logic       o_lock_valid,
    output lock_post_t o_lock
);

  localparam int LAT = 4;
  localparam int DRAIN = 8;
  localparam int CH_W = $clog2(NUM_CHANNELS);

  // LOG2
  // Leading one and the NORM_W bits below it, zero-padded for small values
  function automatic norm_t normalize(logic [LONG_W-1:0] value);
    norm_t result;
    result.lead = '0;
    for (int b = 0; b < LONG_W; b++) begin
      if (value[b]) result.lead = LEAD_W'(b);
    end
    result.frac = NORM_W'((value << (LONG_W - 1 - int'(result.lead))) >> (LONG_W - 1 - NORM_W));
    return result;
  endfunction

  // 10 fraction bits, the mantissa rounded to 8 bits; zero gives zero. A rounding
  // carry out of the mantissa moves to the exponent, which keeps the table at 256 entries.
  function automatic logic signed [LOG_W-1:0] log2_of(norm_t norm);
    logic [NORM_W-1:0] index;
    index = NORM_W'(((NORM_W + 1)'(norm.frac) + (NORM_W + 1)'(1)) >> 1);
    return ((LOG_W'(norm.lead) + LOG_W'(index[NORM_W-1])) <<< LOG_FRAC)
        + LOG_W'(LOG2_FRAC[index[NORM_W-2:0]]);
  endfunction

  // Loop shift of a tracking update: 0 first, then about log2 of the updates, capped
  function automatic logic [3:0] track_shift(logic [UPDATES_W-1:0] updates, logic [3:0] limit);
    logic [UPDATES_W-1:0] excess;
    logic [          3:0] shift;
    excess = (updates > UPDATES_W'(2)) ? updates - UPDATES_W'(2) : UPDATES_W'(1);
    shift  = 4'd0;
    for (int b = 0; b < UPDATES_W; b++) begin
      if (excess[b]) shift = 4'(b);
    end
    if (shift == 4'd0) shift = 4'd1;
    if (updates == '0) shift = 4'd0;
    return (shift > limit) ? limit : shift;
  endfunction

  // Exponent n of the out-of-window rail level, the least integer for which 4^n >= S
  function automatic logic [3:0] rail_exponent(logic [POWER_REG_W-1:0] setpoint);
    logic [3:0] n;
    n = 4'd8;
    for (int k = 7; k >= 0; k--) begin
      if ({16'd0, setpoint} <= (32'd1 << (2 * k))) n = 4'(k);
    end
    return n;
  endfunction

  // Out-of-window rail level: 2^(7 + n), so 4 to 8 times the RMS magnitude
  // that S asks for
  function automatic logic [SAMPLE_W-1:0] rail_level(logic [3:0] n);
    return (RAIL_LOG2_BASE + int'(n) >= SAMPLE_W - 1) ? SAMPLE_W'(16'h7fff) :
        SAMPLE_W'(1 << (RAIL_LOG2_BASE + int'(n)));
  endfunction

  // Setpoint power in units of 4^n, 1,024 S / 4^n
  function automatic logic [BASE_W-1:0] base_power(logic [POWER_REG_W-1:0] setpoint, logic [3:0] n);
    return BASE_W'(((POWER_REG_W + SETPOINT_LOG2_UNIT)'(setpoint) << SETPOINT_LOG2_UNIT) >> (2 * n));
  endfunction

  // Output rail magnitude rounded to units of 2^n, at most 2^COARSE_W - 1
  function automatic logic [COARSE_W-1:0] coarse(logic signed [SAMPLE_W-1:0] rail, logic [3:0] n);
    logic [SAMPLE_W:0] magnitude;
    logic [SAMPLE_W:0] rounded;
    magnitude = rail[SAMPLE_W-1] ? (SAMPLE_W + 1)'(-(SAMPLE_W + 1)'(rail)) : (SAMPLE_W + 1)'(rail);
    rounded   = (n == '0) ? magnitude : (magnitude + ((SAMPLE_W + 1)'(1) << (n - 4'd1))) >> n;
    return (rounded > (SAMPLE_W + 1)'((1 << COARSE_W) - 1)) ? COARSE_W'((1 << COARSE_W) - 1) :
        COARSE_W'(rounded);
  endfunction

  // Low rail level: 8 sqrt(S) from the leading one p of S and the three bits
  // below it, LOW_ROOT[8 (p mod 2) + f] 2^floor(p/2) / 4
  function automatic logic [LOW_W-1:0] low_level(logic [POWER_REG_W-1:0] setpoint);
    int lead;
    logic [POWER_REG_W+2:0] scaled;
    logic [3:0] index;
    lead = 0;
    for (int b = 0; b < POWER_REG_W; b++) begin
      if (setpoint[b]) lead = b;
    end
    scaled = (POWER_REG_W + 3)'(setpoint) << 3;
    index  = {1'(lead % 2), 3'(scaled >> lead)};
    return LOW_W'(((LOW_W + LOW_ROOT_SHIFT)'(LOW_ROOT[index]) << (lead / 2)) >> LOW_ROOT_SHIFT);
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
      .MACRO       (CTX_MACRO)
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
  logic [LAT-1:1] stage_valid_r;
  // The AGC reads no token field in the second cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  tok_t [LAT-1:1] stage_tok_r;
  /* verilator lint_on UNUSEDSIGNAL */

  dh_beat_pipe #(
      .STAGES(LAT - 1)
  ) u_beat_pipe (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tok_valid),
      .i_tok  (i_tok),
      .o_valid(stage_valid_r),
      .o_tok  (stage_tok_r)
  );

  logic sample3;

  assign sample3 = stage_valid_r[3] && stage_tok_r[3].data_valid;

  // GAIN DECODE
  // The slot's gain is read in cycle 1; it changes only between slots.
  logic signed [         3:0] gain_int;
  logic        [MANT_SEL-1:0] gain_frac;
  logic        [         4:0] shift_r;
  logic signed [  POST_W-1:0] post_r;

  assign gain_int  = work.gain[GAIN_W-1-:4];
  assign gain_frac = work.gain[GAIN_FRAC-1-:MANT_SEL];

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[1]) begin
      shift_r <= 5'(14 - int'(gain_int));
      post_r  <= work.gain[GAIN_W-1-:POST_W];
    end
  end

  // STEP THRESHOLDS
  // A rail is out of window when |y| >= A, which on the halved product h of
  // the output rounding is h >= 2A - 1 or h <= -2A. Saturation is included,
  // since A never exceeds 32,767. A rail is low when |y| < B, which is
  // 1 - 2B <= h <= 2B - 2.
  localparam int RAIL_W = SAMPLE_W + 3;
  localparam int LIMIT_W = RISE_W + 1;

  // Multiple of the base power by a small constant, as shifted adds
  function automatic logic [LIMIT_W-1:0] times(logic [BASE_W-1:0] base, int factor);
    logic [LIMIT_W-1:0] sum;
    sum = '0;
    for (int b = 0; b < 5; b++) begin
      if (factor[b]) sum = sum + (LIMIT_W'(base) << b);
    end
    return sum;
  endfunction

  logic        [       CH_W-1:0] work_index;
  logic        [POWER_REG_W-1:0] work_setpoint_r;
  logic        [            1:0] work_band_r;
  logic signed [     RAIL_W-1:0] rail_high_r;
  logic signed [     RAIL_W-1:0] rail_low_r;
  logic signed [     RAIL_W-1:0] quiet_high_r;
  logic signed [     RAIL_W-1:0] quiet_low_r;
  logic                          gain_at_max_work_r;
  logic        [            3:0] work_exponent;
  logic        [     BASE_W-1:0] work_base;
  logic        [            3:0] coarse_shift_r;
  logic        [    LIMIT_W-1:0] rise_drift_r;
  logic        [    LIMIT_W-1:0] rise_limit_r;
  logic        [    LIMIT_W-1:0] fall_drift_r;
  logic        [    LIMIT_W-1:0] fall_limit_r;

  assign work_index    = work_chan[CH_W-1:0];
  assign work_exponent = rail_exponent(work_setpoint_r);
  assign work_base     = base_power(work_setpoint_r, work_exponent);

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[1]) begin
      if (work.applied != '0) begin
        work_setpoint_r <= work.applied;
      end else begin
        work_setpoint_r <= (i_live[work_index].agc_setpoint != '0) ?
            i_live[work_index].agc_setpoint : builtin_setpoint(i_mode[work_index].order);
      end
      work_band_r <= i_mode[work_index].ratio[RATIO_W-1-:2];
      gain_at_max_work_r <= work.gain == GAIN_W'((1 << (GAIN_W - 1)) - 1);
    end
    if (stage_valid_r[2]) begin
      rail_high_r    <= (RAIL_W'(rail_level(work_exponent)) <<< 1) - RAIL_W'(1);
      rail_low_r     <= -(RAIL_W'(rail_level(work_exponent)) <<< 1);
      quiet_high_r   <= (RAIL_W'(low_level(work_setpoint_r)) <<< 1) - RAIL_W'(2);
      quiet_low_r    <= RAIL_W'(1) - (RAIL_W'(low_level(work_setpoint_r)) <<< 1);
      coarse_shift_r <= work_exponent;
      rise_drift_r   <= times(work_base, RISE_DRIFT);
      fall_drift_r   <= times(work_base, FALL_FRACTION) >> FALL_SHIFT;
      unique case (work_band_r)
        2'b11: begin
          rise_limit_r <= times(work_base, RISE_LIMIT_NEAR);
          fall_limit_r <= times(work_base, FALL_LIMIT_NEAR);
        end
        2'b10: begin
          rise_limit_r <= times(work_base, RISE_LIMIT_MID);
          fall_limit_r <= times(work_base, FALL_LIMIT_MID);
        end
        default: begin
          rise_limit_r <= times(work_base, RISE_LIMIT_FAR);
          fall_limit_r <= times(work_base, FALL_LIMIT_FAR);
        end
      endcase
    end
  end

  // SHARED MULTIPLIERS
  // Cycle 1 squares the sample for the power sum, cycle 2 applies the gain.
  // Operands are registered a cycle ahead, so no select sits in front of the
  // multipliers.
  logic signed [  SAMPLE_W-1:0] mul_a_re_r;
  logic signed [  SAMPLE_W-1:0] mul_a_im_r;
  logic signed [    MANT_W-1:0] mul_b_re_r;
  logic signed [    MANT_W-1:0] mul_b_im_r;
  logic signed [    PROD_W-1:0] prod_re_r;
  logic signed [    PROD_W-1:0] prod_im_r;
  logic        [SAMPLE_W*2-1:0] power_r;

  always_ff @(posedge i_clk) begin
    if (i_tok_valid) begin
      mul_a_re_r <= i_tok.data.re;
      mul_a_im_r <= i_tok.data.im;
      mul_b_re_r <= i_tok.data.re;
      mul_b_im_r <= i_tok.data.im;
    end else if (stage_valid_r[1]) begin
      mul_a_re_r <= stage_tok_r[1].data.re;
      mul_a_im_r <= stage_tok_r[1].data.im;
      mul_b_re_r <= MANT_W'(EXP2_MANT[gain_frac]);
      mul_b_im_r <= MANT_W'(EXP2_MANT[gain_frac]);
    end
  end

  always_ff @(posedge i_clk) begin
    prod_re_r <= mul_a_re_r * mul_b_re_r;
    prod_im_r <= mul_a_im_r * mul_b_im_r;
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[2]) begin
      power_r <= (SAMPLE_W * 2)'(prod_re_r) + (SAMPLE_W * 2)'(prod_im_r);
    end
  end

  // GAIN OUTPUT
  // floor((p + 2^(s-1)) / 2^s) equals floor((floor(p / 2^(s-1)) + 1) / 2). The
  // shift goes first, so the rounding is a narrow increment and the saturation
  // test runs beside it.
  localparam int HALF_W = SAMPLE_W + 2;

  function automatic logic signed [SAMPLE_W-1:0] scale(logic signed [PROD_W-1:0] halved);
    if (halved >= PROD_W'(65535)) begin
      return 16'sd32767;
    end
    if (halved < -PROD_W'(65537)) begin
      return -16'sd32768;
    end
    return SAMPLE_W'((HALF_W'(halved) + HALF_W'(1)) >>> 1);
  endfunction

  logic signed [  PROD_W-1:0] halved_re;
  logic signed [  PROD_W-1:0] halved_im;
  logic signed [SAMPLE_W-1:0] out_re;
  logic signed [SAMPLE_W-1:0] out_im;
  logic                       out_of_window;
  logic                       low_sample;
  logic                       step_armed;
  logic                       run_armed;
  logic                       run_detect;
  logic                       step_detect;

  assign halved_re = prod_re_r >>> (shift_r - 5'd1);
  assign halved_im = prod_im_r >>> (shift_r - 5'd1);
  assign out_re = scale(halved_re);
  assign out_im = scale(halved_im);
  assign out_of_window = halved_re >= PROD_W'(rail_high_r) || halved_re <= PROD_W'(rail_low_r)
      || halved_im >= PROD_W'(rail_high_r) || halved_im <= PROD_W'(rail_low_r);

  assign low_sample = halved_re <= PROD_W'(quiet_high_r) && halved_re >= PROD_W'(quiet_low_r)
      && halved_im <= PROD_W'(quiet_high_r) && halved_im >= PROD_W'(quiet_low_r);

  // STEP SUMS
  // Two one-sided cumulative sums of the output power in base units. U rises
  // while the power stays above twice the setpoint and D while it stays below
  // 0.31 of it, and each is floored at zero. The coarse squares are 7 x 7.
  localparam int SUM_W = LIMIT_W + 2;

  logic        [      COARSE_W-1:0] coarse_re;
  logic        [      COARSE_W-1:0] coarse_im;
  logic        [COARSE_POWER_W-1:0] coarse_power;
  logic signed [         SUM_W-1:0] rise_next;
  logic signed [         SUM_W-1:0] fall_next;
  logic                             rise_detect;
  logic                             fall_detect;
  logic        [        RISE_W-1:0] rise_kept;
  logic        [        FALL_W-1:0] fall_kept;

  assign coarse_re = coarse(out_re, coarse_shift_r);
  assign coarse_im = coarse(out_im, coarse_shift_r);
  assign coarse_power = COARSE_POWER_W'(coarse_re * coarse_re) + COARSE_POWER_W'(coarse_im * coarse_im);
  assign rise_next = SUM_W'(work.rise_sum) + SUM_W'(coarse_power) - SUM_W'(rise_drift_r);
  assign fall_next = SUM_W'(work.fall_sum) + SUM_W'(fall_drift_r) - SUM_W'(coarse_power);
  assign rise_kept = rise_next[SUM_W-1] ? '0 : RISE_W'(rise_next);
  assign fall_kept = fall_next[SUM_W-1] ? '0 : FALL_W'(fall_next);

  // Detection is armed once a tracking update has followed the last jump, so
  // the cold-start ramp runs as before. The low run and D are not counted at
  // the gain's upper limit, where no step down can be followed.
  assign step_armed = work.step == STEP_IDLE && work.updates != '0;
  assign run_armed = step_armed && !gain_at_max_work_r;
  assign run_detect = run_armed && low_sample && work.fast_count == FAST_COUNT_W'(LOW_RUN - 1);
  assign rise_detect = step_armed && rise_next >= $signed(SUM_W'(rise_limit_r));
  assign fall_detect = run_armed && fall_next >= $signed(SUM_W'(fall_limit_r));
  assign step_detect = sample3 && ((step_armed && out_of_window) || rise_detect || fall_detect
      || run_detect);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tok_valid  <= 1'b0;
      o_gain_valid <= 1'b0;
    end else begin
      o_tok_valid  <= stage_valid_r[3];
      o_gain_valid <= stage_valid_r[3] && stage_tok_r[3].hdr.last;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tok       <= stage_tok_r[3];
    o_tok.data  <= '0;
    o_tok.hold  <= stage_tok_r[3].hold || work.step != STEP_IDLE || step_detect;
    o_gain_chan <= stage_tok_r[3].hdr.chan;
    o_gain      <= post_r;
    if (sample3) begin
      o_tok.data.re <= out_re;
      o_tok.data.im <= out_im;
    end
  end

  // POWER SUM
  // Cycle 3 adds the sample's power. In the last beat this is the swap cycle,
  // so the write lands in the outgoing context.
  agc_ctx_t summed;

  // While idle the step window holds the current run of low samples. It
  // restarts at a detecting sample, so the step jump measures the new level
  // only, but a low sample that D detects carries the run on, so a deep step
  // down is taken at the slot end as after a run of 16. A sample that ends a
  // detected run before the slot end cancels the detection, since a quiet
  // stretch of the signal ends so.
  always_comb begin
    summed             = work;
    summed.short_sum   = work.short_sum + SHORT_W'(power_r);
    summed.short_count = work.short_count + SHORT_COUNT_W'(1);
    summed.fast_sum    = work.fast_sum + FAST_W'(power_r);
    summed.fast_count  = work.fast_count + FAST_COUNT_W'(1);
    summed.rise_sum    = '0;
    summed.fall_sum    = '0;
    unique case (work.step)
      STEP_IDLE: begin
        if ((step_armed && out_of_window) || rise_detect || fall_detect) begin
          summed.step = STEP_DETECT;
          if (!(fall_detect && low_sample)) begin
            summed.fast_sum   = FAST_W'(power_r);
            summed.fast_count = FAST_COUNT_W'(1);
          end
        end else begin
          if (step_armed) summed.rise_sum = rise_kept;
          if (run_armed) summed.fall_sum = fall_kept;
          if (!run_armed || !low_sample) begin
            summed.fast_sum   = '0;
            summed.fast_count = '0;
          end else if (run_detect) begin
            summed.step     = STEP_DROP;
            summed.rise_sum = '0;
            summed.fall_sum = '0;
          end
        end
      end
      STEP_DROP: begin
        if (!low_sample) begin
          summed.fast_sum   = '0;
          summed.fast_count = '0;
          summed.step       = STEP_IDLE;
        end
      end
      default: ;
    endcase
  end

  // GAIN UPDATE
  // Runs on the retired set in the eight cycles after the slot's last beat,
  // once the short window holds at least SHORT_WINDOW samples. The retired set
  // is written only in the last of them, so it reads the same throughout.
  localparam int STEP_W = GAIN_W + 8;

  // Gain step that moves the output log power by a log error
  function automatic logic signed [STEP_W-1:0] gain_step(logic signed [LOG_W-1:0] log_error);
    return STEP_W'(log_error) <<< (GAIN_FRAC - LOG_FRAC - 1);
  endfunction

  localparam int UPDATE_STAGES = DRAIN;

  logic [UPDATE_STAGES-1:0] update_stage_r;  // stage s runs in cycle 4 + s
  logic                     short_full;

  assign short_full = retired.short_count >= SHORT_COUNT_W'(SHORT_WINDOW);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_stage_r <= '0;
    end else begin
      update_stage_r <= {
        update_stage_r[UPDATE_STAGES-2:0], stage_valid_r[3] && stage_tok_r[3].hdr.last
      };
    end
  end

  // Slot's last beat: setpoint, loss-of-signal power and epoch of its channel
  logic   [       CH_W-1:0] last_index;
  logic   [POWER_REG_W-1:0] setpoint_r;
  logic   [POWER_REG_W-1:0] los_power_r;
  logic                     level_far_r;
  epoch_t                   update_epoch_r;

  assign last_index = stage_tok_r[3].hdr.chan[CH_W-1:0];

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[3] && stage_tok_r[3].hdr.last) begin
      setpoint_r <= (i_live[last_index].agc_setpoint != '0) ? i_live[last_index].agc_setpoint :
          builtin_setpoint(
          i_mode[last_index].order
      );
      los_power_r <= i_tune[last_index].los_power;
      level_far_r <= !i_mode[last_index].ratio[RATIO_W-1];
      update_epoch_r <= stage_tok_r[3].hdr.epoch;
    end
  end

  // Stage 0: long sums, normalization, live settings
  logic  [      LONG_W-1:0] long_sum_r;
  logic  [LONG_COUNT_W-1:0] long_count_r;
  logic                     short_full_r;
  norm_t                    short_sum_norm_r;
  norm_t                    short_count_norm_r;
  norm_t                    setpoint_norm_r;
  norm_t                    los_power_norm_r;
  logic  [             3:0] shift_limit_r;
  logic                     gain_at_max_r;
  norm_t                    fast_sum_norm_r;
  norm_t                    fast_count_norm_r;
  logic                     fast_full_r;
  logic                     fast_min_r;
  logic  [ POWER_REG_W-1:0] effective_r;
  logic  [ POWER_REG_W-1:0] moved_r;
  logic                     move_wanted_r;

  // Effective setpoint Se, and the applied setpoint one move toward S
  logic  [ POWER_REG_W-1:0] effective;
  logic  [ POWER_REG_W-1:0] move_size;
  logic  [   POWER_REG_W:0] move_up;
  logic  [   POWER_REG_W:0] move_down;
  logic  [ POWER_REG_W-1:0] moved;

  assign effective = (retired.applied != '0) ? retired.applied : setpoint_r;
  assign move_size = (retired.applied >> MOVE_SHIFT != '0) ? retired.applied >> MOVE_SHIFT :
      POWER_REG_W'(1);
  assign move_up = (POWER_REG_W + 1)'(retired.applied) + (POWER_REG_W + 1)'(move_size);
  assign move_down = (POWER_REG_W + 1)'(retired.applied) - (POWER_REG_W + 1)'(move_size);

  always_comb begin
    if (setpoint_r > retired.applied) begin
      moved = (move_up < (POWER_REG_W + 1)'(setpoint_r)) ? POWER_REG_W'(move_up) : setpoint_r;
    end else begin
      moved = (move_down > (POWER_REG_W + 1)'(setpoint_r)) ? POWER_REG_W'(move_down) : setpoint_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_stage_r[0]) begin
      effective_r        <= effective;
      moved_r            <= moved;
      move_wanted_r      <= retired.applied != '0 && retired.applied != setpoint_r;
      short_full_r       <= short_full;
      long_sum_r         <= retired.long_sum + LONG_W'(retired.short_sum);
      long_count_r       <= retired.long_count + LONG_COUNT_W'(retired.short_count);
      short_sum_norm_r   <= normalize(LONG_W'(retired.short_sum));
      short_count_norm_r <= normalize(LONG_W'(retired.short_count));
      setpoint_norm_r    <= normalize(LONG_W'(effective));
      los_power_norm_r   <= normalize(LONG_W'(los_power_r));
      shift_limit_r      <= i_live[retired_chan[CH_W-1:0]].agc_shift;
      gain_at_max_r      <= retired.gain == GAIN_W'((1 << (GAIN_W - 1)) - 1);
      fast_sum_norm_r    <= normalize(LONG_W'(retired.fast_sum));
      fast_count_norm_r  <= normalize(LONG_W'(retired.fast_count));
      fast_full_r        <= retired.fast_count >= FAST_COUNT_W'(FAST_WINDOW);
      fast_min_r         <= retired.fast_count >= FAST_COUNT_W'(FAST_MIN);
    end
  end

  // Stage 1: short logs, long normalization, gear
  logic signed [       LOG_W-1:0] log_short_sum_r;
  logic signed [       LOG_W-1:0] log_short_count_r;
  logic signed [       LOG_W-1:0] log_setpoint_r;
  logic signed [       LOG_W-1:0] log_los_power_r;
  norm_t                          long_sum_norm_r;
  norm_t                          long_count_norm_r;
  logic                           window_full_r;
  logic        [             3:0] track_shift_r;
  logic        [LONG_COUNT_W-1:0] window;
  logic signed [       LOG_W-1:0] log_fast_sum_r;
  logic signed [       LOG_W-1:0] log_fast_count_r;
  norm_t                          moved_norm_r;

  assign window = LONG_COUNT_W'(SHORT_WINDOW) << ((retired.updates > UPDATES_W'(LONG_LEVELS))
                                                  ? LONG_LEVELS : int'(retired.updates));

  always_ff @(posedge i_clk) begin
    if (update_stage_r[1]) begin
      log_short_sum_r   <= log2_of(short_sum_norm_r);
      log_short_count_r <= log2_of(short_count_norm_r);
      log_setpoint_r    <= log2_of(setpoint_norm_r) + LOG_W'(SETPOINT_LOG2_UNIT <<< LOG_FRAC);
      log_los_power_r   <= log2_of(los_power_norm_r) + LOG_W'(SETPOINT_LOG2_UNIT <<< LOG_FRAC);
      long_sum_norm_r   <= normalize(long_sum_r);
      long_count_norm_r <= normalize(LONG_W'(long_count_r));
      window_full_r     <= long_count_r >= window;
      track_shift_r     <= track_shift(retired.updates, shift_limit_r);
      log_fast_sum_r    <= log2_of(fast_sum_norm_r);
      log_fast_count_r  <= log2_of(fast_count_norm_r);
      moved_norm_r      <= normalize(LONG_W'(moved_r));
    end
  end

  // Stage 2: short log power, target, long logs
  logic signed [LOG_W-1:0] short_power_r;
  logic signed [LOG_W-1:0] target_r;
  logic signed [LOG_W-1:0] log_long_sum_r;
  logic signed [LOG_W-1:0] log_long_count_r;
  logic signed [LOG_W-1:0] los_margin_r;
  logic signed [LOG_W-1:0] fast_power_r;
  logic signed [LOG_W-1:0] log_moved_r;

  // The output power of the short window is below the loss-of-signal power
  // exactly when the short error exceeds this margin.
  always_ff @(posedge i_clk) begin
    if (update_stage_r[2]) begin
      los_margin_r     <= log_setpoint_r - log_los_power_r;
      short_power_r    <= log_short_sum_r - log_short_count_r;
      target_r         <= log_setpoint_r - LOG_W'(retired.gain >>> (GAIN_FRAC - LOG_FRAC - 1));
      log_long_sum_r   <= log2_of(long_sum_norm_r);
      log_long_count_r <= log2_of(long_count_norm_r);
      fast_power_r     <= log_fast_sum_r - log_fast_count_r;
      log_moved_r      <= log2_of(moved_norm_r) + LOG_W'(SETPOINT_LOG2_UNIT <<< LOG_FRAC);
    end
  end

  // Stage 3: short error, long log power
  logic signed [LOG_W-1:0] short_error_r;
  logic signed [LOG_W-1:0] long_power_r;
  logic signed [LOG_W-1:0] fast_error_r;
  logic signed [LOG_W-1:0] move_error_r;

  always_ff @(posedge i_clk) begin
    if (update_stage_r[3]) begin
      move_error_r  <= log_moved_r - log_setpoint_r;
      short_error_r <= target_r - short_power_r;
      long_power_r  <= log_long_sum_r - log_long_count_r;
      fast_error_r  <= target_r - fast_power_r;
    end
  end

  // Stage 4: long error, gear choice, lock figures, level average
  logic signed [LOG_W-1:0] level_next_r;
  logic signed [LOG_W-1:0] level_now;
  logic signed [LOG_W-1:0] level_delta;

  // The average runs in IDLE after the first tracking update and is zero otherwise
  assign level_now = LOG_W'($signed(retired.level));
  assign level_delta = (short_error_r - level_now) >>> (level_far_r ? LEVEL_SHIFT_FAR : LEVEL_SHIFT_NEAR);

  always_ff @(posedge i_clk) begin
    if (update_stage_r[4]) begin
      if (retired.step == STEP_IDLE && retired.updates != '0) begin
        level_next_r <= level_now + level_delta;
      end else begin
        level_next_r <= '0;
      end
    end
  end

  logic signed [LOG_W-1:0] long_error_r;
  logic                    jump_r;
  logic                    settled_r;
  logic                    lost_r;
  logic                    step_jump_r;

  // Step jump: the pending jump of a detection, or a step window 6 dB off the
  // target while settling
  always_ff @(posedge i_clk) begin
    if (update_stage_r[4]) begin
      unique case (retired.step)
        STEP_DETECT: step_jump_r <= fast_min_r;
        STEP_DROP: step_jump_r <= 1'b1;
        STEP_SETTLE: begin
          step_jump_r <= fast_full_r && (fast_error_r >= LOG_W'(RESTEP_ERROR)
              || fast_error_r <= -LOG_W'(RESTEP_ERROR));
        end
        default: step_jump_r <= 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_stage_r[4]) begin
      long_error_r <= target_r - long_power_r;
      jump_r <= short_error_r >= LOG_W'(FAST_ERROR) || short_error_r <= -LOG_W'(FAST_ERROR);
      settled_r <= short_error_r < LOG_W'(SETTLE_ERROR) && short_error_r > -LOG_W'(SETTLE_ERROR);
      lost_r <= gain_at_max_r && short_error_r > los_margin_r;
    end
  end

  // Stage 5: a large error over a whole tracking window restarts the ramp
  localparam logic signed [STEP_W-1:0] LATE_MAX = STEP_W'(LATE_LIMIT);

  // Move of a late correction, bounded to LATE_LIMIT
  function automatic logic signed [STEP_W-1:0] late_step(logic signed [LOG_W-1:0] log_error);
    logic signed [STEP_W-1:0] full;
    full = gain_step(log_error);
    if (full > LATE_MAX) return LATE_MAX;
    if (full < -LATE_MAX) return -LATE_MAX;
    return full;
  endfunction

  logic                     reacquire_r;
  logic                     jump_held_r;
  logic                     level_change_r;
  logic signed [STEP_W-1:0] track_step_r;
  logic signed [STEP_W-1:0] move_step_r;
  logic        [ AGE_W-1:0] age_next_r;
  logic                     late_r;
  logic signed [STEP_W-1:0] late_step_r;
  logic                     reacquire;
  logic                     aged;
  logic        [ AGE_W-1:0] age_next;

  assign reacquire = window_full_r && retired.updates >= UPDATES_W'(LONG_LEVELS)
      && (long_error_r >= LOG_W'(REACQUIRE_ERROR) || long_error_r <= -LOG_W'(REACQUIRE_ERROR));
  assign aged = retired.step == STEP_IDLE && retired.updates != '0
      && (level_next_r >= LOG_W'(LEVEL_AGE_ERROR) || level_next_r <= -LOG_W'(LEVEL_AGE_ERROR))
      && level_next_r[LOG_W-1] == retired.level[LEVEL_W-1];
  assign age_next = !aged ? '0 : (retired.age == '1) ? retired.age : retired.age + AGE_W'(1);

  always_ff @(posedge i_clk) begin
    if (update_stage_r[5]) begin
      jump_held_r <= jump_r;
      reacquire_r <= reacquire;
      level_change_r <= level_next_r >= LOG_W'(LEVEL_ERROR) || level_next_r <= -LOG_W'(LEVEL_ERROR);
      track_step_r <= gain_step(long_error_r) >>> track_shift_r;
      move_step_r <= gain_step(move_error_r);
      age_next_r <= age_next;
      late_r <= age_next > AGE_W'(AGE_LIMIT);
      late_step_r <= reacquire ? late_step(long_error_r) : late_step(short_error_r);
    end
  end

  // Stage 6: gain step and the next gear
  // Every jump after the cold start is held like a step jump, since the
  // slicer sees it as a level step. A setpoint move keeps u and the windows,
  // because it shifts the target and the gain alike.
  localparam logic signed [STEP_W-1:0] RAMP_MAX = STEP_W'(RAMP_LIMIT);
  localparam logic signed [STEP_W-1:0] FIRST_MAX = STEP_W'(FIRST_LIMIT);

  logic signed [   STEP_W-1:0] step_r;
  logic        [UPDATES_W-1:0] updates_r;
  logic                        restart_window_r;
  logic                        restart_short_r;
  logic                        restart_fast_r;
  logic                        write_r;
  step_e                       step_next_r;
  logic signed [  LEVEL_W-1:0] level_r;
  logic        [    AGE_W-1:0] age_r;
  logic                        pooled_r;
  logic                        limited_r;
  logic                        move_r;
  logic                        slow_update;
  logic                        move_due;
  logic signed [   STEP_W-1:0] ramp_step;

  // The gear rules run on a full short window unless a step jump is pending
  assign slow_update = short_full_r && retired.step inside {STEP_IDLE, STEP_SETTLE};
  assign move_due = move_wanted_r && retired.step == STEP_IDLE
      && retired.quiet == QUIET_W'(QUIET_UPDATES);

  always_comb begin
    ramp_step = track_step_r;
    if (retired.limited && retired.updates != '0) begin
      if (track_step_r > RAMP_MAX) begin
        ramp_step = RAMP_MAX;
      end else if (track_step_r < -RAMP_MAX) begin
        ramp_step = -RAMP_MAX;
      end
    end else if (retired.limited && retired.pooled) begin
      if (track_step_r > FIRST_MAX) begin
        ramp_step = FIRST_MAX;
      end else if (track_step_r < -FIRST_MAX) begin
        ramp_step = -FIRST_MAX;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_stage_r[6]) begin
      step_r           <= '0;
      updates_r        <= retired.updates;
      restart_window_r <= 1'b0;
      restart_short_r  <= 1'b0;
      restart_fast_r   <= fast_full_r && retired.step == STEP_SETTLE;
      write_r          <= (fast_full_r && retired.step == STEP_SETTLE) || slow_update;
      step_next_r      <= retired.step;
      level_r          <= retired.level;
      age_r            <= retired.age;
      pooled_r         <= retired.pooled;
      limited_r        <= retired.limited;
      move_r           <= 1'b0;
      if (step_jump_r) begin
        step_r           <= gain_step(fast_error_r);
        updates_r        <= '0;
        restart_window_r <= 1'b1;
        restart_short_r  <= 1'b1;
        restart_fast_r   <= 1'b1;
        write_r          <= 1'b1;
        step_next_r      <= STEP_SETTLE;
        level_r          <= '0;
        age_r            <= '0;
        pooled_r         <= 1'b0;
        limited_r        <= 1'b1;
      end else if (slow_update) begin
        restart_window_r <= jump_held_r || window_full_r || (level_change_r && !late_r);
        restart_short_r  <= 1'b1;
        level_r          <= LEVEL_W'(level_next_r);
        age_r            <= age_next_r;
        if (retired.step == STEP_SETTLE && !jump_held_r) step_next_r <= STEP_IDLE;
        if (jump_held_r) begin
          step_r    <= gain_step(short_error_r);
          updates_r <= '0;
          level_r   <= '0;
          age_r     <= '0;
          pooled_r  <= 1'b1;
          limited_r <= retired.updates != '0 || retired.step == STEP_SETTLE;
          if (retired.step == STEP_IDLE && retired.updates != '0) begin
            restart_fast_r <= 1'b1;
            step_next_r    <= STEP_SETTLE;
          end
        end else if (late_r && (reacquire_r || level_change_r)) begin
          // The equalizer has most likely restored such a step on its own
          // and closed its restore period, so a whole jump would add to its
          // gain. The move keeps u and leaves the rest to the tracking.
          step_r         <= late_step_r;
          restart_fast_r <= 1'b1;
          step_next_r    <= STEP_SETTLE;
          level_r        <= '0;
          age_r          <= '0;
        end else if (reacquire_r || level_change_r) begin
          step_r         <= reacquire_r ? gain_step(long_error_r) : gain_step(short_error_r);
          updates_r      <= '0;
          restart_fast_r <= 1'b1;
          step_next_r    <= STEP_SETTLE;
          level_r        <= '0;
          age_r          <= '0;
          pooled_r       <= 1'b1;
          limited_r      <= 1'b1;
        end else if (window_full_r) begin
          step_r <= ramp_step;
          if (retired.updates != '1) updates_r <= retired.updates + UPDATES_W'(1);
        end else if (move_due) begin
          step_r         <= move_step_r;
          restart_fast_r <= 1'b1;
          step_next_r    <= STEP_SETTLE;
          age_r          <= '0;
          move_r         <= 1'b1;
        end
      end
    end
  end

  // Stage 7: new gain, saturated, and the write-back
  localparam logic signed [STEP_W-1:0] GAIN_MAX = (STEP_W'(1) <<< (GAIN_W - 1)) - STEP_W'(1);
  localparam logic signed [STEP_W-1:0] GAIN_MIN = -(STEP_W'(1) <<< (GAIN_W - 1));

  logic signed [STEP_W-1:0] gain_sum;
  agc_ctx_t                 updated;

  always_comb begin
    gain_sum = STEP_W'(retired.gain) + step_r;
    updated = retired;
    updated.updates = updates_r;
    updated.step = step_next_r;
    updated.level = level_r;
    updated.age = age_r;
    updated.pooled = pooled_r;
    updated.limited = limited_r;
    updated.applied = move_r ? moved_r : effective_r;
    if (restart_short_r) begin
      updated.short_sum   = '0;
      updated.short_count = '0;
      updated.long_sum    = restart_window_r ? '0 : long_sum_r;
      updated.long_count  = restart_window_r ? '0 : long_count_r;
    end

    // A step that takes the gain to a limit is left to the loss-of-signal rule
    if (gain_sum >= GAIN_MAX) begin
      updated.gain = GAIN_W'(GAIN_MAX);
      updated.step = STEP_IDLE;
    end else if (gain_sum <= GAIN_MIN) begin
      updated.gain = GAIN_W'(GAIN_MIN);
      updated.step = STEP_IDLE;
    end else begin
      updated.gain = GAIN_W'(gain_sum);
    end

    // The step sums run in IDLE alone
    if (updated.step != STEP_IDLE) begin
      updated.rise_sum = '0;
      updated.fall_sum = '0;
    end

    // A return to idle starts the low run from zero
    if (restart_fast_r || (retired.step != STEP_IDLE && updated.step == STEP_IDLE)) begin
      updated.fast_sum   = '0;
      updated.fast_count = '0;
    end

    // Quiet count: gear updates that begin and end in IDLE
    if (retired.step == STEP_IDLE && updated.step == STEP_IDLE) begin
      if (retired.quiet != QUIET_W'(QUIET_UPDATES)) updated.quiet = retired.quiet + QUIET_W'(1);
    end else begin
      updated.quiet = '0;
    end
  end

  assign work_we    = sample3;
  assign work_d     = summed;
  assign retired_we = update_stage_r[7] && write_r;
  assign retired_d  = updated;

  // LOCK DETECTOR
  // One post for every full short window. A held channel posts neither good
  // nor bad.
  logic held;

  assign held = retired.step != STEP_IDLE || step_jump_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lock_valid <= 1'b0;
    end else begin
      o_lock_valid <= update_stage_r[5] && short_full_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_stage_r[5]) begin
      o_lock.chan  <= retired_chan;
      o_lock.epoch <= update_epoch_r;
      o_lock.good  <= settled_r && !held;
      o_lock.bad   <= lost_r && !held;
    end
  end


  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tok_valid |=> !i_tok_valid ##1 !i_tok_valid)
  else $error("dh_agc: tokens closer than one beat");

  a_work_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample3 |-> work_chan == stage_tok_r[3].hdr.chan)
  else
    $error(
        "dh_agc: sample of channel %0d with channel %0d working", stage_tok_r[3].hdr.chan, work_chan
    );

  a_update_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |update_stage_r |-> retired_open)
  else $error("dh_agc: gain update outside the drain window");

  a_short_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample3 |-> work.short_count < SHORT_COUNT_W'(SHORT_WINDOW + 2 * SLOT_BEATS))
  else $error("dh_agc: short window count %0d out of range", work.short_count);

  a_lock_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lock_valid |-> !(o_lock.good && o_lock.bad) && o_lock.chan == retired_chan)
  else $error("dh_agc: lock post both good and bad, or of another channel");

  a_fast_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample3 |-> work.fast_count < FAST_COUNT_W'(FAST_WINDOW + SLOT_BEATS - 1))
  else $error("dh_agc: step window count %0d out of range", work.fast_count);

  a_drop_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample3 && work.step == STEP_DROP |-> work.fast_count >= FAST_COUNT_W'(LOW_RUN))
  else $error("dh_agc: low run of %0d samples in DROP", work.fast_count);

  a_held_posts_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_stage_r[5] && short_full_r && held |=> !o_lock.good && !o_lock.bad)
  else $error("dh_agc: lock verdict posted while held");

  a_step_sums_in_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample3 && work.step != STEP_IDLE |-> work.rise_sum == '0 && work.fall_sum == '0)
  else $error("dh_agc: step sums %0d and %0d outside IDLE", work.rise_sum, work.fall_sum);

  a_level_change_from_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_stage_r[6] && level_change_r |-> retired.step == STEP_IDLE && retired.updates != '0)
  else $error("dh_agc: level change in step state %0d", retired.step);

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_stage_r[6] && slow_update && !jump_held_r |->
      level_next_r < LOG_W'(1 << (LEVEL_W - 1)) && level_next_r >= -LOG_W'(1 << (LEVEL_W - 1)))
  else $error("dh_agc: level average %0d out of range", level_next_r);

  a_move_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_stage_r[7] && move_r |-> retired.step == STEP_IDLE && retired.applied != '0)
  else $error("dh_agc: setpoint move outside a quiet IDLE");

  a_long_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_stage_r[0] |-> retired.long_count < LONG_COUNT_W'(SHORT_WINDOW << LONG_LEVELS))
  else $error("dh_agc: long window count %0d out of range", retired.long_count);
`endif

endmodule
