// Per-symbol carrier phase loop at the slicer, with its gears and the frequency offload.
module dh_eq_phase
  import dh_pkg::*;
  import dh_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // DETECTOR OUTPUT OF ONE SYMBOL
    input logic                         i_valid,
    input logic signed [LOOP_ERR_W-1:0] i_err,
    input logic signed [  LOOP_ERR_W:0] i_lock,
    input quad_t                        i_quad,
    input logic signed [LOOP_ERR_W-1:0] i_ring_err,   // ring-weighted detector
    input logic signed [  LOOP_ERR_W:0] i_ring_lock,
    input quad_t                        i_ring_quad,
    input logic        [ RING_Q2_W-1:0] i_q2,
    input sym_desc_t                    i_desc,
    input phase_set_t                   i_set,        // the symbol's slot settings

    // LOOP STATE IN THE FOUR CYCLES AFTER THE DETECTOR OUTPUT
    // Nothing else writes it in that time, so each field is read where used.
    /* verilator lint_off UNUSEDSIGNAL */
    input phase_state_t [3:0] i_state,
    /* verilator lint_on UNUSEDSIGNAL */

    // OFFLOAD POST
    output logic                     o_foff_valid,
    output chan_t                    o_foff_chan,
    output epoch_t                   o_foff_epoch,
    output logic signed [FOFF_W-1:0] o_foff,

    // NEW LOOP STATE
    output logic         o_write_valid,
    output phase_state_t o_state,
    output index_t       o_index
);

  localparam int PRODUCT_W = LOOP_ERR_W + 5;
  localparam int SCALED_W = PRODUCT_W + GAIN_POINT;
  localparam int SHIFT_W = 6;
  localparam int FSUM_W = FREQ_W + 3;
  localparam int ADVANCE_W = FREQ_W + 1;
  localparam int ADVANCE_MAX = (1 << (ADVANCE_W - 1)) - 1;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [FSUM_W-1:0] fsum_t;
  typedef logic signed [PHASE_AVG_W-1:0] phase_avg_t;
  typedef logic signed [QUAD_ERR_W+4:0] quad_product_t;
  typedef logic signed [ADVANCE_W-1:0] advance_t;

  function automatic product_t gain_product(logic signed [LOOP_ERR_W-1:0] err,
                                            logic [3:0] mantissa);
    return err * $signed({1'b0, mantissa});
  endfunction

  function automatic fsum_t clamp_step(scaled_t value);
    if (value > scaled_t'(STEP_MAX)) return fsum_t'(STEP_MAX);
    if (value < -scaled_t'(STEP_MAX)) return -fsum_t'(STEP_MAX);
    return fsum_t'(value);
  endfunction

  function automatic logic signed [FOFF_W-1:0] clamp_post(logic signed [FREQ_W-1:0] value);
    if (value > FREQ_W'((1 << (FOFF_W - 1)) - 1)) return FOFF_W'((1 << (FOFF_W - 1)) - 1);
    if (value < -FREQ_W'(1 << (FOFF_W - 1))) return FOFF_W'(-(1 << (FOFF_W - 1)));
    return value[FOFF_W-1:0];
  endfunction

  function automatic logic signed [FREQ_W-1:0] clamp_freq(fsum_t value);
    if (value > fsum_t'(FREQ_MAX)) return FREQ_W'(FREQ_MAX);
    if (value < -fsum_t'(FREQ_MAX)) return FREQ_W'(-FREQ_MAX);
    return value[FREQ_W-1:0];
  endfunction

  function automatic logic signed [FREQ_W-1:0] clamp_half_step(scaled_t value);
    if (value > (scaled_t'(FREQ_MAX) <<< 1)) return FREQ_W'(FREQ_MAX);
    if (value < -(scaled_t'(FREQ_MAX) <<< 1)) return FREQ_W'(-FREQ_MAX);
    return FREQ_W'(value >>> 1);
  endfunction

  // STAGE CONTROL
  // Cycle k here is cycle 17 + k of the sweep.
  logic [5:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[4:1], i_valid};
    end
  end

  // INPUT
  logic signed [LOOP_ERR_W-1:0] err_r;
  logic signed [  LOOP_ERR_W:0] lock_r;
  quad_t                        quad_r;
  logic signed [LOOP_ERR_W-1:0] ring_err_r;
  logic signed [  LOOP_ERR_W:0] ring_lock_r;
  quad_t                        ring_quad_r;
  logic        [ RING_Q2_W-1:0] q2_r;
  sym_desc_t                    desc_r      [1:3];
  phase_set_t                   set_r       [1:3];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      err_r       <= i_err;
      lock_r      <= i_lock;
      quad_r      <= i_quad;
      ring_err_r  <= i_ring_err;
      ring_lock_r <= i_ring_lock;
      ring_quad_r <= i_ring_quad;
      q2_r        <= i_q2;
    end
    desc_r[1] <= i_desc;
    set_r[1]  <= i_set;
    for (int stage = 2; stage <= 3; stage++) begin
      desc_r[stage] <= desc_r[stage-1];
      set_r[stage]  <= set_r[stage-1];
    end
  end

  // DETECTOR CHOICE
  // At 32- and 128-QAM the ring-weighted detector replaces the plain fourth
  // power while the channel's mean |q|^2 is settled and the symbol not held.
  logic                         ring;
  logic signed [LOOP_ERR_W-1:0] err_pick;
  logic signed [  LOOP_ERR_W:0] lock_pick;
  quad_t                        quad_pick;
  quad_t                        quad_pick_r;

  assign ring = cross_order(desc_r[1].order) && i_state[0].ring_settled && !desc_r[1].held;
  assign err_pick = (ring && !desc_r[1].phase_dd) ? ring_err_r : err_r;
  assign lock_pick = ring ? ring_lock_r : lock_r;
  assign quad_pick = ring ? ring_quad_r : quad_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      quad_pick_r <= quad_pick;
    end
  end

  // GAIN PRODUCTS
  // The gain is the tracking gain once LMS has handed the loop to the
  // decision-directed detector, and the gear's own gain before that. At the
  // cross orders the narrow gear runs one shift wider in its trial, and two
  // shifts wider in the first half of it, while it pulls in the frequency it
  // started from.
  gain_t                      gain;
  logic        [         1:0] gear;
  product_t                   kp_product_r;
  product_t                   ki_product_r;
  logic        [ SHIFT_W-1:0] kp_shift_r;
  logic        [ SHIFT_W-1:0] ki_shift_r;
  logic signed [LOOP_ERR_W:0] lock_2r;

  always_comb begin
    if (desc_r[1].phase_dd) begin
      gain = set_r[1].track;
      gear = 2'd0;
    end else begin
      gain = i_state[0].narrow ? set_r[1].narrow : set_r[1].wide;
      gear = gear_shift(desc_r[1].order, i_state[0].narrow);
      if (i_state[0].narrow && i_state[0].settle != '1 && gear != 2'd0) begin
        gear = gear - 2'd1;
      end
      if (i_state[0].narrow && !i_state[0].settle[SETTLE_W-1] && gear != 2'd0) begin
        gear = gear - 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      kp_product_r <= gain_product(err_pick, gain.kp_mantissa);
      ki_product_r <= gain_product(err_pick, gain.ki_mantissa);
      kp_shift_r   <= SHIFT_W'(gain.kp_shift) + SHIFT_W'(gear);
      ki_shift_r   <= SHIFT_W'(gain.ki_shift) + SHIFT_W'({gear, 1'b0});
      lock_2r      <= lock_pick;
    end
  end

  // FREQUENCY TERM
  // Im(q_n conj(q_n-1)) of the fourth powers, times the gain mantissa. Both
  // products are 8 by 8 bits.
  logic signed   [2*NDA_W-1:0] quad_cross_a;
  logic signed   [2*NDA_W-1:0] quad_cross_b;
  quad_product_t               freq_product_r;

  assign quad_cross_a = quad_pick.im * i_state[0].quad.re;
  assign quad_cross_b = quad_pick.re * i_state[0].quad.im;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      freq_product_r <= (quad_product_t'(quad_cross_a) - quad_product_t'(quad_cross_b)) *
          $signed({1'b0, FLL_MANTISSA});
    end
  end

  // STEPS, POST AND LOCK FIGURE
  logic        [THETA_W-1:0] phase_step_r;
  logic signed [ FREQ_W-1:0] half_step_r;  // dP / 2, signed
  fsum_t                     freq_step_r;
  fsum_t                     fll_step_r;
  scaled_t                   fll_scaled;
  logic                      fll_on;
  logic signed [ FOFF_W-1:0] post_r;
  phase_avg_t                avg_r;
  // The phase step wraps modulo one cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  scaled_t                   kp_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  scaled_t                   ki_scaled;
  logic                      avg_update;

  assign kp_scaled = (scaled_t'(kp_product_r) <<< GAIN_POINT) >>> kp_shift_r;
  assign ki_scaled = (scaled_t'(ki_product_r) <<< GAIN_POINT) >>> ki_shift_r;
  assign avg_update = set_r[2].run && !desc_r[2].held;
  assign fll_scaled = (scaled_t'(freq_product_r) <<< GAIN_POINT) >>> (SHIFT_W'(FLL_SHIFT)
      + SHIFT_W'(fll_slow(
      desc_r[2].order
  )));
  assign fll_on = desc_r[2].eq_mode == EQ_CMA && !i_state[1].narrow;

  // Nothing is handed to the derotator before LMS, and then eight times
  // slower than the programmed shift. A constant-modulus equalizer that
  // converged at an offset holds it as a phase ramp across its taps, which a
  // fast offload would twist faster than the taps follow.
  logic               offload;
  logic [SHIFT_W-1:0] offload_shift;

  assign offload = set_r[2].offload && desc_r[2].eq_mode == EQ_LMS;
  assign offload_shift = SHIFT_W'(set_r[2].offload_shift) + SHIFT_W'(OFFLOAD_SLOW);

  // FALLBACK HOLD
  // After a fallback to constant modulus f holds while the gear is wide, until
  // the gear turns narrow, so a detector that the lost feedback has left weak
  // cannot walk it off.
  logic fallback;
  logic freq_hold_r;
  logic fallback_r;
  logic fallback_4r;

  assign fallback = desc_r[2].eq_mode == EQ_CMA && (i_state[1].frozen || i_state[1].lms_last);

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      freq_hold_r <= fallback && !i_state[1].narrow;
      fallback_r  <= fallback;
    end
  end

  // MEAN |q|^2 AND ITS CHECK
  // A check every 2^RING_COUNT_W symbols not held compares the mean of the
  // symbol's parity with the one stored at the check before.
  logic                                     parity;
  logic [ RING_MEAN_W-1:0]                  mean_now;
  logic [ RING_MEAN_W-1:0]                  mean_next;
  logic [  RING_REF_W-1:0]                  mean_ref;
  logic [  RING_REF_W-1:0]                  mean_change;
  logic [             1:0][RING_MEAN_W-1:0] ring_mean_r;
  logic [  RING_REF_W-1:0]                  ring_ref_r;
  logic [RING_COUNT_W-1:0]                  ring_count_r;
  logic                                     ring_settled_r;

  assign parity = desc_r[2].count[0];
  assign mean_now = i_state[1].ring_mean[parity];
  assign mean_next = mean_now - (mean_now >> RING_MEAN_SHIFT) + RING_MEAN_W'(q2_r);
  assign mean_ref = mean_next[RING_MEAN_W-1:RING_MEAN_SHIFT];
  assign mean_change = (mean_ref > i_state[1].ring_ref) ? mean_ref - i_state[1].ring_ref :
      i_state[1].ring_ref - mean_ref;

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      ring_mean_r <= i_state[1].ring_mean;
      ring_ref_r <= i_state[1].ring_ref;
      ring_settled_r <= i_state[1].ring_settled;
      if (desc_r[2].held) begin
        ring_count_r   <= '0;
        ring_settled_r <= 1'b0;
      end else begin
        ring_mean_r[parity] <= mean_next;
        if (i_state[1].ring_count == '1) begin
          ring_settled_r <= mean_change <= ring_settle_limit(i_state[1].ring_ref);
          ring_ref_r <= mean_ref;
          ring_count_r <= '0;
        end else begin
          ring_count_r <= i_state[1].ring_count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      phase_step_r <= kp_scaled[THETA_W-1:0];
      half_step_r <= clamp_half_step(kp_scaled);
      freq_step_r <= clamp_step(ki_scaled);
      fll_step_r <= fll_on ? clamp_step(fll_scaled) : '0;
      post_r <= offload ? clamp_post(i_state[1].freq >>> offload_shift) : '0;
      avg_r <= avg_update ? i_state[1].phase_avg - (i_state[1].phase_avg >>> PHASE_AVG_SHIFT)
          + phase_avg_t'(lock_2r) : i_state[1].phase_avg;
    end
  end

  // OFFLOAD POST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_foff_valid <= 1'b0;
    end else begin
      o_foff_valid <= valid_r[2] && offload;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      o_foff_chan  <= desc_r[2].chan;
      o_foff_epoch <= desc_r[2].epoch;
    end
  end

  assign o_foff = post_r;

  // FREQUENCY AND GEAR
  // The narrow gear waits until the band-edge loop has been open
  // (carrier_track) for 2^SETTLE_W - 1 symbols of the loop, since its
  // integral cannot follow a derotator frequency that still moves. It starts
  // from the wide gear's mean phase advance per T/2 sample, f + dP / 2 with f
  // as the symbol found it, averaged over 2^ADVANCE_SHIFT symbols, unless f
  // was held after a fallback. The wide gear's f of one symbol can lie
  // further off than the narrow gear holds.
  //
  // A wide-gear phase slip inside that average can still start the narrow
  // gear too far off, and it then turns slowly until its figure falls to
  // GEAR_EXIT. So the narrow gear first runs a trial of 2^SETTLE_W - 1
  // symbols not held, in which the settle count runs again and V keeps the
  // lock figure of the switch. It returns to the wide gear with the count
  // cleared if its figure at the end is below GEAR_ENTER or below three
  // quarters of the one it started with, since a gear that turns keeps
  // about 0.61 of it.
  logic signed [   FREQ_W-1:0] freq_4r;
  phase_avg_t                  avg_4r;
  logic                        narrow_4r;
  logic        [  THETA_W-1:0] phase_step_4r;
  logic                        run_4r;
  logic                        lms_4r;
  logic                        dd_4r;
  logic                        to_narrow_4r;
  logic                        narrow_enter;
  advance_t                    advance_now;
  logic signed [  ADVANCE_W:0] advance_diff_4r;
  logic                        averaging_4r;
  logic        [ SETTLE_W-1:0] settle_4r;

  logic                        trial;
  logic                        trial_fail;
  logic signed [ADVANCE_W-1:0] trial_floor;

  assign narrow_enter = avg_r >= phase_avg_t'(GEAR_ENTER) && set_r[3].offload &&
      i_state[2].settle == '1;
  assign trial = i_state[2].narrow && i_state[2].settle != '1;
  assign trial_floor = i_state[2].advance - (i_state[2].advance >>> 2);
  assign trial_fail = set_r[3].run && set_r[3].offload && !desc_r[3].held && trial
      && i_state[2].settle == SETTLE_LAST
      && (avg_r < phase_avg_t'(GEAR_ENTER) || avg_r < phase_avg_t'(trial_floor));
  assign advance_now = advance_t'(i_state[2].freq) + advance_t'(half_step_r);

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      freq_4r <= set_r[3].run ? clamp_freq(
          fsum_t'(i_state[2].freq) + (freq_hold_r ? fsum_t'(0) : freq_step_r + fll_step_r)
          - fsum_t'(post_r)
      ) : i_state[2].freq;
      fallback_4r <= fallback_r;
      avg_4r <= avg_r;
      if (set_r[3].run && !desc_r[3].held) begin
        narrow_4r <= narrow_enter ? 1'b1 : (avg_r < phase_avg_t'(GEAR_EXIT) || trial_fail) ? 1'b0 :
            i_state[2].narrow;
        to_narrow_4r <= narrow_enter && !i_state[2].narrow;
      end else begin
        narrow_4r <= i_state[2].narrow;
        to_narrow_4r <= 1'b0;
      end
      phase_step_4r <= phase_step_r;
      run_4r        <= set_r[3].run;
      lms_4r        <= desc_r[3].eq_mode == EQ_LMS;
      dd_4r         <= desc_r[3].phase_dd;
      averaging_4r  <= set_r[3].run && !i_state[2].narrow;
      if (set_r[3].run && !desc_r[3].held && narrow_enter && !i_state[2].narrow) begin
        settle_4r <= '0;
      end else if (trial_fail) begin
        settle_4r <= '0;
      end else if (set_r[3].offload) begin
        settle_4r <= (i_state[2].settle == '1 || (trial && desc_r[3].held)) ? i_state[2].settle :
            i_state[2].settle + 1'b1;
      end else if (set_r[3].run) begin
        settle_4r <= '0;
      end else begin
        settle_4r <= i_state[2].settle;
      end
      advance_diff_4r <= (ADVANCE_W + 1)'(advance_now) - (ADVANCE_W + 1)'(i_state[2].advance);
    end
  end

  advance_t advance_new;
  fsum_t    advance_load;
  advance_t switch_figure;

  assign advance_new = averaging_4r ? i_state[3].advance + advance_t'(advance_diff_4r >>> ADVANCE_SHIFT) :
      advance_t'(freq_4r);
  assign advance_load = fsum_t'(advance_new);
  assign switch_figure = (avg_4r > phase_avg_t'(ADVANCE_MAX)) ? ADVANCE_W'(ADVANCE_MAX) :
      (avg_4r < -phase_avg_t'(ADVANCE_MAX) - 1) ? ADVANCE_W'(-ADVANCE_MAX - 1) : avg_4r[ADVANCE_W-1:0];

  // PHASE
  // The phase turns by two steps of the new frequency, one per T/2 sample.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write_valid <= 1'b0;
    end else begin
      o_write_valid <= valid_r[4];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      o_state.theta <= run_4r ? i_state[3].theta + phase_step_4r + (THETA_W'(freq_4r) <<< 1) :
          i_state[3].theta;
      o_state.freq <= (to_narrow_4r && !dd_4r && !fallback_4r) ? clamp_freq(advance_load) : freq_4r;
      o_state.advance <= to_narrow_4r ? switch_figure :
          (narrow_4r && settle_4r != '1) ? i_state[3].advance : advance_new;
      o_state.settle <= settle_4r;
      o_state.phase_avg <= avg_4r;
      o_state.narrow <= narrow_4r;
      o_state.quad <= run_4r ? quad_pick_r : '0;
      o_state.ring_mean <= ring_mean_r;
      o_state.ring_ref <= ring_ref_r;
      o_state.ring_count <= ring_count_r;
      o_state.ring_settled <= ring_settled_r;
      o_state.frozen <= fallback_4r && !to_narrow_4r;
      o_state.lms_last <= lms_4r;
    end
  end

  // Table index, rounded to the nearest step
  logic [THETA_W-INDEX_W-1:0] unused_fraction;

  assign {o_index, unused_fraction} = THETA_W'(o_state.theta + (THETA_W'(1) << (THETA_W - INDEX_W - 1)));

  // ASSERTIONS
`ifndef SYNTHESIS
  a_symbol_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(|valid_r[5:1]))
  else $error("dh_eq_phase: two symbols within five cycles");

  a_freq_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write_valid |-> o_state.freq <= FREQ_W'(FREQ_MAX) && o_state.freq >= -FREQ_W'(FREQ_MAX))
  else $error("dh_eq_phase: frequency term out of range");
`endif

endmodule
