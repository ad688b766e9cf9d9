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

  function automatic logic signed [SAMPLE_W-1:0] scale(logic signed [PROD_W-1:0] product,
                                                       logic [4:0] shift);
    logic signed [PROD_W-1:0] halved;
    halved = product >>> (shift - 5'd1);
    if (halved >= PROD_W'(65535)) begin
      return 16'sd32767;
    end
    if (halved < -PROD_W'(65537)) begin
      return -16'sd32768;
    end
    return SAMPLE_W'((HALF_W'(halved) + HALF_W'(1)) >>> 1);
  endfunction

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
    o_gain_chan <= stage_tok_r[3].hdr.chan;
    o_gain      <= post_r;
    if (sample3) begin
      o_tok.data.re <= scale(prod_re_r, shift_r);
      o_tok.data.im <= scale(prod_im_r, shift_r);
    end
  end

  // POWER SUM
  // Cycle 3 adds the sample's power. In the last beat this is the swap cycle,
  // so the write lands in the outgoing context.
  agc_ctx_t summed;

  always_comb begin
    summed             = work;
    summed.short_sum   = work.short_sum + SHORT_W'(power_r);
    summed.short_count = work.short_count + SHORT_COUNT_W'(1);
  end

  // GAIN UPDATE
  // Runs on the retired set in the eight cycles after the slot's last beat,
  // once the short window holds at least SHORT_WINDOW samples. The retired set
  // is written only in the last of them, so it reads the same throughout.
  localparam int STEP_W = GAIN_W + 8;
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
  epoch_t                   update_epoch_r;

  assign last_index = stage_tok_r[3].hdr.chan[CH_W-1:0];

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[3] && stage_tok_r[3].hdr.last) begin
      setpoint_r <= (i_live[last_index].agc_setpoint != '0) ? i_live[last_index].agc_setpoint :
          builtin_setpoint(
          i_mode[last_index].order
      );
      los_power_r <= i_tune[last_index].los_power;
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

  always_ff @(posedge i_clk) begin
    if (update_stage_r[0]) begin
      short_full_r       <= short_full;
      long_sum_r         <= retired.long_sum + LONG_W'(retired.short_sum);
      long_count_r       <= retired.long_count + LONG_COUNT_W'(retired.short_count);
      short_sum_norm_r   <= normalize(LONG_W'(retired.short_sum));
      short_count_norm_r <= normalize(LONG_W'(retired.short_count));
      setpoint_norm_r    <= normalize(LONG_W'(setpoint_r));
      los_power_norm_r   <= normalize(LONG_W'(los_power_r));
      shift_limit_r      <= i_live[retired_chan[CH_W-1:0]].agc_shift;
      gain_at_max_r      <= retired.gain == GAIN_W'((1 << (GAIN_W - 1)) - 1);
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
    end
  end

  // Stage 2: short log power, target, long logs
  logic signed [LOG_W-1:0] short_power_r;
  logic signed [LOG_W-1:0] target_r;
  logic signed [LOG_W-1:0] log_long_sum_r;
  logic signed [LOG_W-1:0] log_long_count_r;
  logic signed [LOG_W-1:0] los_margin_r;

  // The output power of the short window is below the loss-of-signal power
  // exactly when the short error exceeds this margin.
  always_ff @(posedge i_clk) begin
    if (update_stage_r[2]) begin
      los_margin_r     <= log_setpoint_r - log_los_power_r;
      short_power_r    <= log_short_sum_r - log_short_count_r;
      target_r         <= log_setpoint_r - LOG_W'(retired.gain >>> (GAIN_FRAC - LOG_FRAC - 1));
      log_long_sum_r   <= log2_of(long_sum_norm_r);
      log_long_count_r <= log2_of(long_count_norm_r);
    end
  end

  // Stage 3: short error, long log power
  logic signed [LOG_W-1:0] short_error_r;
  logic signed [LOG_W-1:0] long_power_r;

  always_ff @(posedge i_clk) begin
    if (update_stage_r[3]) begin
      short_error_r <= target_r - short_power_r;
      long_power_r  <= log_long_sum_r - log_long_count_r;
    end
  end

  // Stage 4: long error, gear choice, lock figures
  logic signed [LOG_W-1:0] long_error_r;
  logic                    jump_r;
  logic                    settled_r;
  logic                    lost_r;

  always_ff @(posedge i_clk) begin
    if (update_stage_r[4]) begin
      long_error_r <= target_r - long_power_r;
      jump_r <= short_error_r >= LOG_W'(FAST_ERROR) || short_error_r <= -LOG_W'(FAST_ERROR);
      settled_r <= short_error_r < LOG_W'(SETTLE_ERROR) && short_error_r > -LOG_W'(SETTLE_ERROR);
      lost_r <= gain_at_max_r && short_error_r > los_margin_r;
    end
  end

  // Stage 5: a large error over a whole tracking window restarts the ramp
  logic reacquire_r;
  logic jump_held_r;

  always_ff @(posedge i_clk) begin
    if (update_stage_r[5]) begin
      jump_held_r <= jump_r;
      reacquire_r <= window_full_r && retired.updates >= UPDATES_W'(LONG_LEVELS)
          && (long_error_r >= LOG_W'(REACQUIRE_ERROR) || long_error_r <= -LOG_W'(REACQUIRE_ERROR));
    end
  end

  // Stage 6: gain step and the next gear
  logic signed [   STEP_W-1:0] step_r;
  logic        [UPDATES_W-1:0] updates_r;
  logic                        restart_window_r;

  always_ff @(posedge i_clk) begin
    if (update_stage_r[6]) begin
      step_r           <= '0;
      updates_r        <= retired.updates;
      restart_window_r <= jump_held_r || window_full_r;
      if (jump_held_r) begin
        step_r    <= STEP_W'(short_error_r) <<< (GAIN_FRAC - LOG_FRAC - 1);
        updates_r <= '0;
      end else if (reacquire_r) begin
        step_r    <= STEP_W'(long_error_r) <<< (GAIN_FRAC - LOG_FRAC - 1);
        updates_r <= '0;
      end else if (window_full_r) begin
        step_r <= (STEP_W'(long_error_r) <<< (GAIN_FRAC - LOG_FRAC - 1)) >>> track_shift_r;
        if (retired.updates != '1) updates_r <= retired.updates + UPDATES_W'(1);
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
    updated.short_sum = '0;
    updated.short_count = '0;
    updated.updates = updates_r;
    updated.long_sum = restart_window_r ? '0 : long_sum_r;
    updated.long_count = restart_window_r ? '0 : long_count_r;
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
  assign retired_we = update_stage_r[7] && short_full_r;
  assign retired_d  = updated;

  // LOCK DETECTOR
  // One post for every gain update, from the short window that drove it.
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
      o_lock.good  <= settled_r;
      o_lock.bad   <= lost_r;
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
      sample3 |-> work.short_count < SHORT_COUNT_W'(SHORT_WINDOW + SLOT_BEATS - 1))
  else $error("dh_agc: short window count %0d out of range", work.short_count);

  a_lock_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lock_valid |-> !(o_lock.good && o_lock.bad) && o_lock.chan == retired_chan)
  else $error("dh_agc: lock post both good and bad, or of another channel");

  a_long_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_stage_r[0] |-> retired.long_count < LONG_COUNT_W'(SHORT_WINDOW << LONG_LEVELS))
  else $error("dh_agc: long window count %0d out of range", retired.long_count);
`endif

endmodule
