// Gardner timing error detector and PI loop filter at two samples per symbol.
module dh_ted
  import dh_pkg::*;
  import dh_interp_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CHANNELS-1:0] i_restart,
    input loopctl_t [NUM_CHANNELS-1:0] i_loopctl,

    input logic i_tok_valid,
    input tok_t i_tok,

    // DEROTATOR OUTPUT FOR ACQUISITION
    input logic i_acq_valid,
    input tok_t i_acq_tok,

    // TIMING MAILBOX
    output logic o_tim_valid,
    output chan_t o_tim_chan,
    output epoch_t o_tim_epoch,
    output logic signed [TIM_W-1:0] o_tim_prop,
    output logic signed [TIM_W-1:0] o_tim_integ,
    output logic o_tim_reload,  // with o_tim_valid: the integrator rested on its limit and restarts

    // TUNING
    /* verilator lint_off UNUSEDSIGNAL */
    input tune_t [NUM_CHANNELS-1:0] i_tune,  // timing gains only
    input mode_t [NUM_CHANNELS-1:0] i_mode,  // order, for the detector's scale
    /* verilator lint_on UNUSEDSIGNAL */

    // LOCK DETECTOR
    output logic       o_lock_valid,
    output lock_post_t o_lock
);

  localparam int CH_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam string CTX_MACRO = "fakeram7_128x64";  // 3 rows of 64 bits per channel
  localparam int CTX_WORD_W = 64;
  localparam int PIPE = 10;
  localparam int LATE = PRE_LATENCY;  // the Gardner error starts this many cycles after the front
  localparam int BACK_STAGE = 7 + LATE;  // integrator updates in this cycle after i_tok_valid
  localparam int POST_STAGE = 5;  // lock post leaves in the cycle after this one
  localparam int REST_MAX = 2 ** REST_W - 1;
  localparam int DRAIN_CYCLES = BACK_STAGE - BEAT_CYCLES;
  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int PROD_W = SAMPLE_W + DIFF_W;
  localparam int ERR_SHIFT = 2 * (SAMPLE_W - 1) - ERR_FRAC;
  localparam int PROP_LIFT = TIM_W - ERR_FRAC;  // error scale to 2^-24 output intervals
  localparam int STEP_LIFT = INTEG_W - ERR_FRAC;  // error scale to the integrator's 2^-32
  localparam int TERM_W = ERR_W + MANT_W;
  localparam int PROP_W = TERM_W + PROP_LIFT;
  localparam int STEP_W = TERM_W + STEP_LIFT;
  localparam int INTEG_SUM_W = INTEG_W + 1;
  localparam int FIGURE_W = LOCK_KEEP_W + LOCK_WINDOW_LOG2 - LOCK_SUB_LOG2 + 1;
  localparam int COMPARE_W = FIGURE_W + LOCK_BAD_SHIFT + 1;
  localparam ted_ctx_t RESET_CTX = '0;

  // SLOT SETTINGS
  logic swap;
  logic started_r;
  logic slot_enable_r;
  logic slot_track_r;

  assign swap = i_tok_valid && i_tok.hdr.first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      slot_enable_r <= 1'b0;
      slot_track_r <= 1'b0;
    end else if (swap) begin
      started_r <= 1'b1;
      slot_enable_r <= i_loopctl[i_tok.hdr.chan[CH_W-1:0]].timing_enable;
      slot_track_r <= i_loopctl[i_tok.hdr.chan[CH_W-1:0]].timing_track;
    end
  end

  // CONTEXT
  ted_ctx_t work;
  ted_ctx_t retired;
  ted_ctx_t work_d;
  ted_ctx_t retired_d;
  logic work_we;
  logic retired_we;
  chan_t work_chan;
  chan_t retired_chan;
  logic retired_open;

  dh_ctx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (TED_CTX_W),
      .WORD_W      (CTX_WORD_W),
      .DRAIN_CYCLES(DRAIN_CYCLES),
      .RESET_CTX   (RESET_CTX),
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

  // TOKEN PIPELINE
  logic live_r;
  logic [PIPE-1:0] err_r;  // an error is computed for the beat in stage k
  logic [PIPE-1:0] last_r;  // the slot's last beat is in stage k
  chan_t chan_r[PIPE];
  epoch_t epoch_r[PIPE];
  logic track_r[PIPE];
  logic enable_r[PIPE];
  tok_t tok1_r;

  logic front;
  logic sample;
  logic held;
  logic err_go;  // a Gardner error starts from the late sample

  assign front  = live_r;
  assign sample = front && tok1_r.data_valid;
  assign held   = tok1_r.hold || (work.hold != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      err_r  <= '0;
      last_r <= '0;
    end else begin
      live_r <= i_tok_valid && (started_r || swap);
      err_r  <= {err_r[PIPE-2:0], err_go};
      last_r <= {last_r[PIPE-2:0], front && tok1_r.hdr.last};
    end
  end

  always_ff @(posedge i_clk) begin
    tok1_r <= i_tok;
    chan_r[0] <= tok1_r.hdr.chan;
    epoch_r[0] <= tok1_r.hdr.epoch;
    track_r[0] <= slot_track_r;
    enable_r[0] <= slot_enable_r;
    for (int s = 1; s < PIPE; s++) begin
      chan_r[s]   <= chan_r[s-1];
      epoch_r[s]  <= epoch_r[s-1];
      track_r[s]  <= track_r[s-1];
      enable_r[s] <= enable_r[s-1];
    end
  end

  // PRE-FILTER
  // The line takes every derotator sample in the front cycle, in both gears,
  // so the filter is primed whenever the gear changes.
  cplx_t newest;
  cplx_t filtered;
  cplx_t [PRE_HISTORY-1:0] line_d;

  dh_ted_prefilter u_prefilter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_src_valid(i_acq_valid),
      .i_src_tok  (i_acq_tok),
      .i_tok_valid(i_tok_valid),
      .i_tok      (i_tok),
      .o_newest   (newest),
      .i_front    (front),
      .i_line     (work.line),
      .o_filtered (filtered)
  );

  assign line_d = {work.line[PRE_HISTORY-2:0], newest};

  // HOLD COUNT
  // A flagged sample and the TED_HOLD_SPAN samples after the flag still carry
  // the level step, so they give no error, clear the history and stay out of
  // the lock sums.
  logic [TED_HOLD_W-1:0] hold_d;

  always_comb begin
    hold_d = work.hold;
    if (sample && tok1_r.hold) begin
      hold_d = TED_HOLD_W'(TED_HOLD_SPAN);
    end else if (sample && held) begin
      hold_d = work.hold - 1'b1;
    end
  end

  // LATE SAMPLE
  // The detector's samples wait PRE_LATENCY cycles for the pre-filter. The
  // acquisition gear takes the filtered derotator sample and the tracking gear
  // the matched-filter sample, delayed alike. The last sample of a slot
  // arrives after the swap and updates the retired set.
  logic [LATE-1:0] late_sample_r;
  logic [LATE-1:0] late_strobe_r;
  logic [LATE-1:0] late_held_r;
  cplx_t late_data_r[LATE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_sample_r <= '0;
    end else begin
      late_sample_r <= {late_sample_r[LATE-2:0], sample};
    end
  end

  always_ff @(posedge i_clk) begin
    late_strobe_r  <= {late_strobe_r[LATE-2:0], tok1_r.strobe};
    late_held_r    <= {late_held_r[LATE-2:0], held};
    late_data_r[0] <= tok1_r.data;
    for (int s = 1; s < LATE; s++) begin
      late_data_r[s] <= late_data_r[s-1];
    end
  end

  logic late;
  logic late_retired;
  logic late_strobe;
  logic late_held;
  logic late_track;
  cplx_t late_data;
  /* verilator lint_off UNUSEDSIGNAL */
  ted_ctx_t late_set;  // history fields only
  /* verilator lint_on UNUSEDSIGNAL */
  logic late_same_gear;

  assign late = late_sample_r[LATE-1];
  assign late_retired = late && (chan_r[LATE-1] != work_chan);
  assign late_strobe = late_strobe_r[LATE-1];
  assign late_held = late_held_r[LATE-1];
  assign late_track = track_r[LATE-1];
  assign late_data = late_track ? late_data_r[LATE-1] : filtered;
  assign late_set = late_retired ? retired : work;
  assign late_same_gear = (late_set.hist_track == late_track);
  assign err_go = late && !late_held && late_strobe && late_same_gear &&
      late_set.have_prev && late_set.have_mid;

  // SAMPLE HISTORY
  // A midpoint counts only after an on-time sample, so every error uses an
  // on-time pair with the midpoint between them. A change of gear changes the
  // source and its delay, so the history of the other source is dropped.
  logic history_prev;
  logic history_mid;
  logic history_have_prev;
  logic history_have_mid;

  always_comb begin
    history_have_prev = late_same_gear && late_set.have_prev;
    history_have_mid  = late_same_gear && late_set.have_mid;
    history_prev      = 1'b0;
    history_mid       = 1'b0;
    if (late_held) begin
      history_have_prev = 1'b0;
      history_have_mid  = 1'b0;
    end else if (late_strobe) begin
      history_prev      = 1'b1;
      history_have_prev = 1'b1;
      history_have_mid  = 1'b0;
    end else begin
      history_mid      = 1'b1;
      history_have_mid = history_have_prev;
    end
  end

  function automatic ted_ctx_t with_history(ted_ctx_t set, cplx_t data, logic track, logic to_prev,
                                            logic to_mid, logic have_prev, logic have_mid);
    ted_ctx_t result;
    result = set;
    if (to_prev) begin
      result.prev = data;
    end
    if (to_mid) begin
      result.mid = data;
    end
    result.have_prev  = have_prev;
    result.have_mid   = have_mid;
    result.hist_track = track;
    return result;
  endfunction

  // GARDNER ERROR
  // e = Re{conj(mid) (y[k] - y[k-1])}, positive when the samples are late.
  // One multiplier takes the real product in one cycle and the imaginary in
  // the next, from operand registers loaded straight from the context.
  logic signed [SAMPLE_W-1:0] mult_a_r;
  logic signed [DIFF_W-1:0] mult_b_r;
  logic signed [SAMPLE_W-1:0] mid_im_r;
  logic signed [DIFF_W-1:0] diff_im_r;
  logic signed [PROD_W-1:0] prod_r;
  logic signed [PROD_W-1:0] prod_re_r;
  logic signed [PROD_W:0] err_sum;
  logic signed [ERR_W-1:0] err_s_r;

  always_ff @(posedge i_clk) begin
    if (err_go) begin
      mult_a_r  <= late_set.mid.re;
      mult_b_r  <= DIFF_W'(late_data.re) - DIFF_W'(late_set.prev.re);
      mid_im_r  <= late_set.mid.im;
      diff_im_r <= DIFF_W'(late_data.im) - DIFF_W'(late_set.prev.im);
    end else if (err_r[0]) begin
      mult_a_r <= mid_im_r;
      mult_b_r <= diff_im_r;
    end
    prod_r <= PROD_W'(mult_a_r) * PROD_W'(mult_b_r);
    if (err_r[1]) begin
      prod_re_r <= prod_r;
    end
  end

  // ORDER SCALE
  // The detector's gain grows with the signal power, which the AGC holds at
  // its own setpoint per order, so the error is raised by the order's shift
  // to the scale of 256-QAM. The shift is read a cycle ahead of its use.
  logic [POWER_SHIFT_W-1:0] order_shift_r;
  logic signed [PROD_W:0] err_scaled;

  always_ff @(posedge i_clk) begin
    if (err_r[1]) begin
      order_shift_r <= order_power_shift(i_mode[chan_r[LATE+1][CH_W-1:0]].order);
    end
  end

  assign err_sum = (PROD_W + 1)'(prod_re_r) + (PROD_W + 1)'(prod_r);
  assign err_scaled = err_sum >>> (ERR_SHIFT - int'(order_shift_r));

  always_ff @(posedge i_clk) begin
    if (err_r[2]) begin
      if (err_scaled > (PROD_W + 1)'(2 ** (ERR_W - 1) - 1)) begin
        err_s_r <= {1'b0, {(ERR_W - 1) {1'b1}}};
      end else if (err_scaled < -(PROD_W + 1)'(2 ** (ERR_W - 1))) begin
        err_s_r <= {1'b1, {(ERR_W - 1) {1'b0}}};
      end else begin
        err_s_r <= ERR_W'(err_scaled);
      end
    end
  end

  // LOOP GAINS
  // Gains are read from the live tuning one cycle ahead of the loop filter, by
  // the channel and gear that travel with the error.
  gain_t gain_r;

  always_ff @(posedge i_clk) begin
    if (err_r[2]) begin
      gain_r <= track_r[LATE+2] ? i_tune[chan_r[LATE+2][CH_W-1:0]].timing_trk
                                : i_tune[chan_r[LATE+2][CH_W-1:0]].timing_acq;
    end
  end

  // INTEGRATOR LIMIT
  // The bound is a fraction of the channel's ratio, so one setting holds the
  // same clock offset at every rate. The product is 24 x 8 bits.
  localparam int BOUND_W = RATIO_W + LIMIT_W;

  logic [RATIO_W-1:0] limit_ratio_r;
  logic [LIMIT_W-1:0] limit_r;
  logic [BOUND_W-1:0] bound_product;
  logic signed [INTEG_SUM_W-1:0] bound_r;

  assign bound_product = BOUND_W'(limit_ratio_r) * BOUND_W'(limit_r);

  always_ff @(posedge i_clk) begin
    if (err_r[2]) begin
      limit_ratio_r <= i_mode[chan_r[LATE+2][CH_W-1:0]].ratio;
      limit_r       <= i_tune[chan_r[LATE+2][CH_W-1:0]].timing_limit;
    end
    if (err_r[3]) begin
      bound_r <= INTEG_SUM_W'(bound_product >> LIMIT_SHIFT);
    end
  end

  // LOOP FILTER
  // The mantissa products are four bits wide on one side, so a gain of
  // mantissa x 2^-shift costs no general multiplier.
  logic signed [MANT_W:0] kp_mant;
  logic signed [MANT_W:0] ki_mant;
  logic signed [PROP_W-1:0] prop_term;
  logic signed [STEP_W-1:0] step_term;
  logic signed [STEP_W-1:0] step_shifted;
  logic signed [PROP_W-1:0] prop_r;
  logic signed [INTEG_W-1:0] step_r;

  assign kp_mant = {1'b0, gain_r.kp_mantissa};
  assign ki_mant = {1'b0, gain_r.ki_mantissa};
  assign prop_term = (PROP_W'(err_s_r) * PROP_W'(kp_mant)) <<< PROP_LIFT;
  assign step_term = (STEP_W'(err_s_r) * STEP_W'(ki_mant)) <<< STEP_LIFT;
  assign step_shifted = step_term >>> gain_r.ki_shift;

  // A shift below 6 can take the integrator step past 32 bits, so it saturates.
  always_ff @(posedge i_clk) begin
    if (err_r[3]) begin
      prop_r <= prop_term >>> gain_r.kp_shift;
      if (step_shifted > STEP_W'(2 ** (INTEG_W - 1) - 1)) begin
        step_r <= {1'b0, {(INTEG_W - 1) {1'b1}}};
      end else if (step_shifted < -STEP_W'(2 ** (INTEG_W - 1))) begin
        step_r <= {1'b1, {(INTEG_W - 1) {1'b0}}};
      end else begin
        step_r <= INTEG_W'(step_shifted);
      end
    end
  end

  // INTEGRATOR
  // The integrator is read two cycles before it is written, so the set select,
  // the add and the limit fall in different cycles. The last symbols of a slot
  // reach these stages after the swap and use the retired set. With the loop
  // open the integrator is held at zero.
  //
  // The limit replaces the saturation at 32 bits. Errors that find the
  // integrator on the limit are counted until a good lock verdict clears the
  // count. The count is not cleared inside the limit, because a loop slipping
  // near the limit leaves it every slip cycle. At 2^REST_W the integrator is
  // taken back to zero, which gives the NCO the programmed ratio again.
  localparam int ERR_STAGE = BACK_STAGE - LATE - 2;  // err_r index of the write-back
  localparam int CHAN_STAGE = BACK_STAGE - 2;  // chan_r index of the write-back

  logic read;
  logic read_retired;
  logic back;
  logic back_retired;
  logic signed [INTEG_W-1:0] integ_in_r;
  logic [REST_W-1:0] rest_in_r;
  logic signed [INTEG_SUM_W-1:0] integ_sum_r;
  logic signed [INTEG_W-1:0] integ_new;
  logic [REST_W-1:0] rest_new;
  logic reload;

  assign read = err_r[ERR_STAGE-2];
  assign read_retired = read && (chan_r[CHAN_STAGE-2] != work_chan);
  assign back = err_r[ERR_STAGE];
  assign back_retired = back && (chan_r[CHAN_STAGE] != work_chan);

  always_ff @(posedge i_clk) begin
    if (read) begin
      integ_in_r <= read_retired ? retired.integ : work.integ;
      rest_in_r  <= read_retired ? retired.rest : work.rest;
    end
    if (err_r[ERR_STAGE-1]) begin
      integ_sum_r <= INTEG_SUM_W'(integ_in_r) + INTEG_SUM_W'(step_r);
    end
  end

  always_comb begin
    integ_new = INTEG_W'(integ_sum_r);
    rest_new  = '0;
    reload    = 1'b0;
    if (!enable_r[CHAN_STAGE]) begin
      integ_new = '0;
    end else if ((integ_sum_r >= bound_r) || (integ_sum_r <= -bound_r)) begin
      if (rest_in_r == REST_W'(REST_MAX)) begin
        integ_new = '0;
        reload    = 1'b1;
      end else begin
        integ_new = (integ_sum_r >= bound_r) ? INTEG_W'(bound_r) : INTEG_W'(-bound_r);
        rest_new  = rest_in_r + 1'b1;
      end
    end else begin
      rest_new = rest_in_r;
    end
  end

  // LOCK DETECTOR
  // Every sample adds its power to the sum of its sub-window, and to the
  // difference with the sign of its phase, in the cycle after the front while
  // its slot still holds the working set. The on-time sample that completes a
  // sub-window replaces the oldest of the four kept ones. Held samples are
  // left out.
  localparam int SCALED_W = SAMPLE_W - 7;

  function automatic logic signed [LOCK_SAMPLE_W-1:0] lock_sample(
      logic signed [SCALED_W-1:0] scaled);
    if (scaled > SCALED_W'(2 ** (LOCK_SAMPLE_W - 1) - 1)) begin
      return {1'b0, {(LOCK_SAMPLE_W - 1) {1'b1}}};
    end else if (scaled < -SCALED_W'(2 ** (LOCK_SAMPLE_W - 1) - 1)) begin
      return {1'b1, {(LOCK_SAMPLE_W - 2) {1'b0}}, 1'b1};
    end
    return LOCK_SAMPLE_W'(scaled);
  endfunction

  logic signed [LOCK_SAMPLE_W-1:0] power_re;
  logic signed [LOCK_SAMPLE_W-1:0] power_im;
  logic power_r;  // a sample's power waits in power_value_r
  logic power_on_time_r;
  logic power_held_r;
  logic power_enable_r;
  logic [LOCK_POWER_W-1:0] power_value_r;
  logic [LOCK_SUB_LOG2-1:0] lock_count_nxt;
  logic [LOCK_SUBS_W-1:0] lock_subs_nxt;
  logic [LOCK_SLOT_W-1:0] lock_slot_nxt;
  logic [LOCK_SUM_W-1:0] lock_sum_nxt;
  logic signed [LOCK_SUM_W-1:0] lock_diff_nxt;
  logic keep_we;
  lock_keep_t keep_wdata;
  logic [LOCK_SUM_W-1:0] sum_add;
  logic signed [LOCK_SUM_W-1:0] diff_add;

  assign power_re = lock_sample(tok1_r.data.re[SAMPLE_W-1-:SCALED_W]);
  assign power_im = lock_sample(tok1_r.data.im[SAMPLE_W-1-:SCALED_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_r <= 1'b0;
    end else begin
      power_r <= sample;
    end
  end

  always_ff @(posedge i_clk) begin
    power_on_time_r <= tok1_r.strobe;
    power_held_r    <= held;
    power_enable_r  <= slot_enable_r;
    power_value_r   <= LOCK_POWER_W'(power_re * power_re) + LOCK_POWER_W'(power_im * power_im);
  end

  assign sum_add = work.lock_sum + LOCK_SUM_W'(power_value_r);
  assign diff_add = power_on_time_r ? work.lock_diff + LOCK_SUM_W'(power_value_r)
                                    : work.lock_diff - LOCK_SUM_W'(power_value_r);

  always_comb begin
    lock_count_nxt  = work.lock_count;
    lock_subs_nxt   = work.lock_subs;
    lock_slot_nxt   = work.lock_slot;
    lock_sum_nxt    = work.lock_sum;
    lock_diff_nxt   = work.lock_diff;
    keep_we         = 1'b0;
    keep_wdata.sum  = LOCK_KEEP_W'(sum_add >> LOCK_KEEP_SHIFT);
    keep_wdata.diff = LOCK_KEEP_W'(diff_add >>> LOCK_KEEP_SHIFT);
    // An open loop posts bad from the slot's enable, so the kept sub-windows
    // are dropped and the loop posts neither until four are complete again.
    if (!power_enable_r) begin
      lock_count_nxt = '0;
      lock_subs_nxt  = '0;
      lock_slot_nxt  = '0;
      lock_sum_nxt   = '0;
      lock_diff_nxt  = '0;
    end else if (!power_held_r) begin
      lock_sum_nxt  = sum_add;
      lock_diff_nxt = diff_add;
      if (power_on_time_r) begin
        lock_count_nxt = work.lock_count + 1'b1;
        if (work.lock_count == '1) begin
          keep_we = 1'b1;
          lock_slot_nxt = work.lock_slot + 1'b1;
          lock_sum_nxt = '0;
          lock_diff_nxt = '0;
          if (work.lock_subs != LOCK_SUBS_W'(LOCK_SUBS)) begin
            lock_subs_nxt = work.lock_subs + 1'b1;
          end
        end
      end
    end
  end

  // KEPT SUB-WINDOWS
  // One word per channel and sub-window. A completed sub-window is written in
  // its power cycle, one cycle after a front. The verdict reads only in front
  // cycles and in the cycles before them, so no read meets a write.
  localparam int KEEP_DEPTH = NUM_CHANNELS * LOCK_SUBS;
  localparam int KEEP_AW = $clog2(KEEP_DEPTH);
  localparam int JUDGE_CYCLES = 8;
  localparam logic [JUDGE_CYCLES-1:0] JUDGE_READS = 8'b0010_1101;  // cycles 0, 2, 3 and 5
  localparam logic [JUDGE_CYCLES-1:0] JUDGE_ADDS = JUDGE_READS << 1;

  logic keep_re;
  logic [KEEP_AW-1:0] keep_raddr;
  lock_keep_t keep_rdata;

  dh_ram_1r1w #(
      .DEPTH(KEEP_DEPTH),
      .WIDTH($bits(lock_keep_t)),
      .MACRO("fakeregfile_64x64")
  ) u_keep (
      .i_clk  (i_clk),
      .i_we   (power_r && keep_we),
      .i_waddr({chan_r[0][CH_W-1:0], work.lock_slot}),
      .i_wdata(keep_wdata),
      .i_wmask('1),
      .i_re   (keep_re),
      .i_raddr(keep_raddr),
      .o_rdata(keep_rdata)
  );

  // LOCK VERDICT
  // The slot's first beat starts the verdict: four reads, a running total of
  // the sums and differences, then the compare. It is ready long before the
  // slot's last beat posts it.
  //   good: contrast above 2^-LOCK_GOOD_SHIFT, bad: at or below 2^-LOCK_BAD_SHIFT
  logic judge;
  logic [JUDGE_CYCLES-2:0] judge_r;
  logic [JUDGE_CYCLES-1:0] judge_at;  // bit k: cycle k after the judging front
  logic [CH_W-1:0] judge_chan_r;
  logic [LOCK_SLOT_W-1:0] judge_slot_r;
  logic judge_full_r;
  logic [FIGURE_W-1:0] figure_sum_r;
  logic signed [FIGURE_W-1:0] figure_diff_r;
  logic verdict_good;
  logic verdict_good_r;
  logic verdict_bad_r;
  logic [CH_W-1:0] verdict_chan_r;

  assign judge = front && tok1_r.hdr.first;
  assign verdict_good = judge_full_r && ((COMPARE_W'(figure_diff_r) <<< LOCK_GOOD_SHIFT) > $signed(
      COMPARE_W'(figure_sum_r)
  ));
  assign judge_at = {judge_r, judge};
  assign keep_re = |(judge_at & JUDGE_READS);
  assign keep_raddr = judge ? {tok1_r.hdr.chan[CH_W-1:0], LOCK_SLOT_W'(0)} : {judge_chan_r, judge_slot_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      judge_r <= '0;
    end else begin
      judge_r <= judge_at[JUDGE_CYCLES-2:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (judge) begin
      judge_chan_r <= tok1_r.hdr.chan[CH_W-1:0];
      judge_slot_r <= LOCK_SLOT_W'(1);
      judge_full_r <= (work.lock_subs == LOCK_SUBS_W'(LOCK_SUBS));
    end else if (keep_re) begin
      judge_slot_r <= judge_slot_r + 1'b1;
    end

    if (judge_at[1]) begin
      figure_sum_r  <= FIGURE_W'(keep_rdata.sum);
      figure_diff_r <= FIGURE_W'(keep_rdata.diff);
    end else if (|(judge_at & JUDGE_ADDS)) begin
      figure_sum_r  <= figure_sum_r + FIGURE_W'(keep_rdata.sum);
      figure_diff_r <= figure_diff_r + FIGURE_W'(keep_rdata.diff);
    end

    if (judge_at[JUDGE_CYCLES-1]) begin
      verdict_chan_r <= judge_chan_r;
      verdict_good_r <= verdict_good;
      verdict_bad_r <= judge_full_r && ((COMPARE_W'(figure_diff_r) <<< LOCK_BAD_SHIFT) <= $signed(
          COMPARE_W'(figure_sum_r)
      ));
    end
  end

  // COUNT CLEAR
  // A good verdict clears the count in the cycle before the slot's first
  // integrator read. A later clear would meet a read whose write-back then
  // restores the old count, so the latencies are checked here.
  logic rest_clear;

  assign rest_clear = judge_at[JUDGE_CYCLES-1] && verdict_good;

  if (JUDGE_CYCLES > BACK_STAGE - 3) begin : g_clear_check
    $error(
        "dh_ted: the verdict in cycle %0d misses the first integrator read in cycle %0d",
        JUDGE_CYCLES,
        BACK_STAGE - 2
    );
  end

  // CONTEXT WRITES
  // Front, late sample, write-back and lock sums each own their fields, so
  // writes that meet in one cycle merge.
  always_comb begin
    work_d = work;
    if (sample) begin
      work_d.line = line_d;
    end
    if (front) begin
      work_d.hold = hold_d;
    end
    if (late && !late_retired) begin
      work_d = with_history(
        work_d,
        late_data,
        late_track,
        history_prev,
        history_mid,
        history_have_prev,
        history_have_mid
      );
    end
    if (back && !back_retired) begin
      work_d.integ = integ_new;
      work_d.rest  = rest_new;
    end
    if (rest_clear) begin
      work_d.rest = '0;
    end
    if (power_r) begin
      work_d.lock_count = lock_count_nxt;
      work_d.lock_subs  = lock_subs_nxt;
      work_d.lock_slot  = lock_slot_nxt;
      work_d.lock_sum   = lock_sum_nxt;
      work_d.lock_diff  = lock_diff_nxt;
    end
    work_we = front || (late && !late_retired) || (back && !back_retired) || power_r ||
        judge_at[JUDGE_CYCLES-1];
    retired_d = retired;
    if (late_retired) begin
      retired_d = with_history(
        retired_d,
        late_data,
        late_track,
        history_prev,
        history_mid,
        history_have_prev,
        history_have_mid
      );
    end
    if (back_retired) begin
      retired_d.integ = integ_new;
      retired_d.rest  = rest_new;
    end
    retired_we = late_retired || back_retired;
  end

  // MAILBOX POST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tim_valid <= 1'b0;
    end else begin
      o_tim_valid <= back;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tim_chan   <= chan_r[CHAN_STAGE];
    o_tim_epoch  <= epoch_r[CHAN_STAGE];
    o_tim_integ  <= TIM_W'(integ_new >>> (INTEG_W - TIM_W));
    o_tim_reload <= reload;
    if (prop_r > PROP_W'(2 ** (TIM_W - 1) - 1)) begin
      o_tim_prop <= {1'b0, {(TIM_W - 1) {1'b1}}};
    end else if (prop_r < -PROP_W'(2 ** (TIM_W - 1))) begin
      o_tim_prop <= {1'b1, {(TIM_W - 1) {1'b0}}};
    end else begin
      o_tim_prop <= TIM_W'(prop_r);
    end
  end

  // LOCK POST
  // The slot's last beat posts its verdict at the integrator stage.
  logic post;

  assign post = last_r[POST_STAGE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lock_valid <= 1'b0;
    end else begin
      o_lock_valid <= post;
    end
  end

  always_ff @(posedge i_clk) begin
    o_lock.chan  <= chan_r[POST_STAGE];
    o_lock.epoch <= epoch_r[POST_STAGE];
    o_lock.good  <= enable_r[POST_STAGE] && verdict_good_r;
    o_lock.bad   <= !enable_r[POST_STAGE] || verdict_bad_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tok_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_valid |=> !i_tok_valid ##1 !i_tok_valid)
  else $error("dh_ted: tokens closer than one beat");

  a_read_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_retired |-> retired_open && (retired_chan == chan_r[CHAN_STAGE-2]))
  else $error("dh_ted: late read of channel %0d outside the drain window", chan_r[CHAN_STAGE-2]);

  a_late_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_retired |-> retired_open && (retired_chan == chan_r[LATE-1]))
  else $error("dh_ted: late sample of channel %0d outside the drain window", chan_r[LATE-1]);

  a_verdict_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    judge_at[JUDGE_CYCLES-1] |-> work_chan[CH_W-1:0] == judge_chan_r)
  else $error("dh_ted: verdict of channel %0d outside its slot", judge_chan_r);

  a_clear_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rest_clear |-> !(err_r[ERR_STAGE-2] && (chan_r[CHAN_STAGE-2][CH_W-1:0] == judge_chan_r)) &&
        !(err_r[ERR_STAGE-1] && (chan_r[CHAN_STAGE-1][CH_W-1:0] == judge_chan_r)))
  else $error("dh_ted: count of channel %0d cleared under an integrator read", judge_chan_r);

  a_integ_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    back |-> (INTEG_SUM_W'(integ_new) <= bound_r) && (INTEG_SUM_W'(integ_new) >= -bound_r))
  else $error("dh_ted: integrator of channel %0d beyond its limit", chan_r[CHAN_STAGE]);

  a_reload_at_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    back && reload |-> integ_new == '0 && rest_in_r == REST_W'(REST_MAX))
  else $error("dh_ted: integrator of channel %0d reloaded off its limit", chan_r[CHAN_STAGE]);

  a_errors_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_go |=> !err_go ##1 !err_go)
  else $error("dh_ted: two errors within one beat share the multiplier");

  a_back_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    back_retired |-> retired_open && (retired_chan == chan_r[CHAN_STAGE]))
  else $error("dh_ted: late error of channel %0d outside the drain window", chan_r[CHAN_STAGE]);

  a_front_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) front |-> (work_chan == tok1_r.hdr.chan))
  else $error("dh_ted: beat of channel %0d with channel %0d working", tok1_r.hdr.chan, work_chan);

  a_power_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) power_r |-> (work_chan == chan_r[0]))
  else $error("dh_ted: power of channel %0d with channel %0d working", chan_r[0], work_chan);

  a_verdict_before_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    post && enable_r[POST_STAGE] |-> verdict_chan_r == chan_r[POST_STAGE][CH_W-1:0])
  else $error("dh_ted: lock post of channel %0d without its verdict", chan_r[POST_STAGE]);

  a_keep_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep_re |-> !(power_r && keep_we))
  else $error("dh_ted: kept sub-window read and written in one cycle");

  a_no_error_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late && late_held |-> !err_go)
  else $error("dh_ted: timing error from a held sample of channel %0d", chan_r[LATE-1]);

  a_held_no_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late && late_held && !late_retired |=> !work.have_prev && !work.have_mid)
  else $error("dh_ted: history of channel %0d kept across a held sample", work_chan);

  a_post_once_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lock_valid |=> !o_lock_valid [* SLOT_CYCLES - 1])
  else $error("dh_ted: two lock posts within one slot");

  a_post_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock_valid |-> !(o_lock.good && o_lock.bad))
  else $error("dh_ted: lock post of channel %0d is both good and bad", o_lock.chan);
`endif

endmodule
