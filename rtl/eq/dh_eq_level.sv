// Level detector: the drift of the inner and outer decision errors that triggers a self-hold.
module dh_eq_level
  import dh_pkg::*;
  import dh_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // DECISION, STAGE 15
    input level_t i_dec_level,
    input cplx_t  i_slicer_in,
    input qam_e   i_dec_order,

    // TURN OF THE DECISION AND R AFTER THE SYMBOL BEFORE, STAGE 16
    input logic signed [ TURN_IN_W-1:0] i_turn,
    input logic signed [TURN_SUM_W-1:0] i_turn_sum,

    // SYMBOL, STAGE 17
    input logic                           i_valid,
    input qam_e                           i_order,
    input logic                           i_run,         // LMS after the hand-over, not held
    input logic                           i_hold,        // h above zero, N kept
    input logic signed [ INNER_SUM_W-1:0] i_sum,         // inner error sum q
    input logic signed [ LEVEL_SUM_W-1:0] i_level_sum,   // V after the symbol before
    input logic signed [ LEVEL_SUM_W-1:0] i_outer_sum,   // W after the symbol before
    input logic        [ NOISE_SUM_W-1:0] i_noise_sum,   // N after the symbol before
    input logic        [SPREAD_SUM_W-1:0] i_spread_sum,  // D after the symbol before
    input logic signed [   LEVEL_Q_W-1:0] i_spread_last, // last normalized inner error

    // RESULT, STAGE 21
    output logic                           o_valid,
    output logic signed [ LEVEL_SUM_W-1:0] o_level_sum,
    output logic signed [ LEVEL_SUM_W-1:0] o_outer_sum,
    output logic        [ NOISE_SUM_W-1:0] o_noise_sum,
    output logic        [SPREAD_SUM_W-1:0] o_spread_sum,
    output logic signed [   LEVEL_Q_W-1:0] o_spread_last,
    output logic signed [  TURN_SUM_W-1:0] o_turn_sum,
    output trigger_e                       o_trigger,

    // TURN PART OF THE INNER ERROR SUM, STAGE 17
    output logic signed [TURN_PART_W-1:0] o_turn_corr
);

  localparam int FIRST = 17;
  localparam int LAST = 21;
  localparam int AXIS_W = SAMPLE_W + 2;
  localparam int OUTER_W = INNER_SUM_W;  // both axes, as wide as q

  // STAGE CONTROL
  logic [  LAST:FIRST+1] valid_r;
  logic [LAST-1:FIRST+1] run_r;
  logic                  hold_r;
  qam_e                  order_r [FIRST+1:LAST-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      run_r   <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:FIRST+1], i_valid};
      run_r   <= {run_r[LAST-2:FIRST+1], i_valid && i_run};
    end
  end

  always_ff @(posedge i_clk) begin
    hold_r <= i_hold;
    order_r[FIRST+1] <= i_order;
    for (int stage = FIRST + 2; stage < LAST; stage++) begin
      order_r[stage] <= order_r[stage-1];
    end
  end

  // OUTER ERROR
  // Outward distance of an axis decided at the largest level, from stage 15
  function automatic logic signed [AXIS_W-1:0] outer_error(
      logic signed [LEVEL_W-1:0] level, logic signed [SAMPLE_W-1:0] sample, qam_e order);
    logic signed [AXIS_W-1:0] top;
    top = AXIS_W'(level_limit(order));
    if (level != LEVEL_W'(top) && level != -LEVEL_W'(top)) return '0;
    return (sample[SAMPLE_W-1] ? -AXIS_W'(sample) : AXIS_W'(sample)) - (top <<< LEVEL_SHIFT);
  endfunction

  logic signed [ AXIS_W-1:0] outer_re_r;
  logic signed [ AXIS_W-1:0] outer_im_r;
  logic signed [OUTER_W-1:0] outer_r;

  always_ff @(posedge i_clk) begin
    outer_re_r <= outer_error(i_dec_level.re, i_slicer_in.re, i_dec_order);
    outer_im_r <= outer_error(i_dec_level.im, i_slicer_in.im, i_dec_order);
    outer_r    <= OUTER_W'(outer_re_r) + OUTER_W'(outer_im_r);
  end

  // SPREAD
  // The inner error of an axis scaled to one level (three times at plus or
  // minus 1), so a gain error gives the same value on every inner axis and
  // only a spread changes it from one inner axis to the next.
  function automatic logic signed [AXIS_W-1:0] axis_error(logic signed [LEVEL_W-1:0] level,
                                                          logic signed [SAMPLE_W-1:0] sample);
    logic signed [AXIS_W-1:0] error;
    error = (AXIS_W'(level) <<< LEVEL_SHIFT) - AXIS_W'(sample);
    return level[LEVEL_W-1] ? -error : error;
  endfunction

  function automatic logic inner_axis(logic signed [LEVEL_W-1:0] level,
                                      logic signed [SAMPLE_W-1:0] sample, qam_e order);
    logic signed [AXIS_W-1:0] error;
    error = (AXIS_W'(level) <<< LEVEL_SHIFT) - AXIS_W'(sample);
    if (level > LEVEL_W'(GAIN_INNER) || level < -LEVEL_W'(GAIN_INNER)) return 1'b0;
    if (order == QAM32 && (error > AXIS_W'(1 << LEVEL_SHIFT) || error < -AXIS_W'(1 << LEVEL_SHIFT)))
      return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic signed [LEVEL_Q_W-1:0] normalized(logic signed [AXIS_W-1:0] error,
                                                             logic one);
    logic signed [AXIS_W+1:0] scaled;
    scaled = one ? (AXIS_W + 2)'(error) + ((AXIS_W + 2)'(error) <<< 1) : (AXIS_W + 2)'(error);
    if (scaled > (AXIS_W + 2)'(LEVEL_Q_MAX)) return LEVEL_Q_W'(LEVEL_Q_MAX);
    if (scaled < -(AXIS_W + 2)'(LEVEL_Q_MAX)) return -LEVEL_Q_W'(LEVEL_Q_MAX);
    return scaled[LEVEL_Q_W-1:0];
  endfunction

  localparam int DIFF_W = LEVEL_Q_W + 1;

  logic signed [      AXIS_W-1:0] axis_re_r;
  logic signed [      AXIS_W-1:0] axis_im_r;
  logic                           one_re_r;
  logic                           one_im_r;
  logic        [   FIRST:FIRST-1] inner_re_r;  // stages 16 and 17
  logic        [   FIRST:FIRST-1] inner_im_r;
  logic signed [   LEVEL_Q_W-1:0] norm_re_r;
  logic signed [   LEVEL_Q_W-1:0] norm_im_r;
  logic signed [      DIFF_W-1:0] diff_re_r;
  logic signed [      DIFF_W-1:0] diff_im_own_r;  // from this symbol's real axis
  logic signed [      DIFF_W-1:0] diff_im_last_r;  // from the last inner axis before
  logic                           use_re_r;
  logic                           use_im_r;
  logic                           im_after_re_r;
  logic signed [   LEVEL_Q_W-1:0] last_new_r;
  logic signed [   LEVEL_Q_W-1:0] last_read_r;
  logic        [      DIFF_W-1:0] abs_re_r;
  logic        [      DIFF_W-1:0] abs_im_r;
  logic signed [   LEVEL_Q_W-1:0] last_hold_r;
  logic signed [   LEVEL_Q_W-1:0] last_next_r;
  logic signed [   LEVEL_Q_W-1:0] last_done_r;
  logic signed [   LEVEL_Q_W-1:0] last_out_r;
  logic        [SPREAD_SUM_W-1:0] spread_read_r;
  logic        [SPREAD_SUM_W-1:0] spread_hold_r;
  logic        [SPREAD_SUM_W-1:0] spread_next_r;
  logic        [SPREAD_SUM_W-1:0] spread_out_r;
  logic        [        DIFF_W:0] spread_step;
  logic                           spread_keep_r;

  // stage 16
  always_ff @(posedge i_clk) begin
    axis_re_r           <= axis_error(i_dec_level.re, i_slicer_in.re);
    axis_im_r           <= axis_error(i_dec_level.im, i_slicer_in.im);
    one_re_r            <= i_dec_level.re == LEVEL_W'(1) || i_dec_level.re == -LEVEL_W'(1);
    one_im_r            <= i_dec_level.im == LEVEL_W'(1) || i_dec_level.im == -LEVEL_W'(1);
    inner_re_r[FIRST-1] <= inner_axis(i_dec_level.re, i_slicer_in.re, i_dec_order);
    inner_im_r[FIRST-1] <= inner_axis(i_dec_level.im, i_slicer_in.im, i_dec_order);
  end

  // stage 17
  always_ff @(posedge i_clk) begin
    norm_re_r <= normalized(axis_re_r, one_re_r);
    norm_im_r <= normalized(axis_im_r, one_im_r);
    inner_re_r[FIRST] <= inner_re_r[FIRST-1];
    inner_im_r[FIRST] <= inner_im_r[FIRST-1];
  end

  // stage 18
  always_ff @(posedge i_clk) begin
    diff_re_r      <= DIFF_W'(norm_re_r) - DIFF_W'(i_spread_last);
    diff_im_own_r  <= DIFF_W'(norm_im_r) - DIFF_W'(norm_re_r);
    diff_im_last_r <= DIFF_W'(norm_im_r) - DIFF_W'(i_spread_last);
    use_re_r       <= inner_re_r[FIRST];
    use_im_r       <= inner_im_r[FIRST];
    im_after_re_r  <= inner_re_r[FIRST];
    last_read_r    <= i_spread_last;
    spread_read_r  <= i_spread_sum;
    if (inner_im_r[FIRST]) begin
      last_new_r <= norm_im_r;
    end else if (inner_re_r[FIRST]) begin
      last_new_r <= norm_re_r;
    end else begin
      last_new_r <= i_spread_last;
    end
  end

  // stage 19
  always_ff @(posedge i_clk) begin
    if (!use_re_r) begin
      abs_re_r <= '0;
    end else begin
      abs_re_r <= diff_re_r[DIFF_W-1] ? DIFF_W'(-diff_re_r) : DIFF_W'(diff_re_r);
    end
    if (!use_im_r) begin
      abs_im_r <= '0;
    end else if (im_after_re_r) begin
      abs_im_r <= diff_im_own_r[DIFF_W-1] ? DIFF_W'(-diff_im_own_r) : DIFF_W'(diff_im_own_r);
    end else begin
      abs_im_r <= diff_im_last_r[DIFF_W-1] ? DIFF_W'(-diff_im_last_r) : DIFF_W'(diff_im_last_r);
    end
    spread_hold_r <= spread_read_r;
    last_hold_r   <= last_read_r;
    last_next_r   <= last_new_r;
    spread_keep_r <= hold_r;
  end

  // stage 20
  assign spread_step = (DIFF_W + 1)'(abs_re_r) + (DIFF_W + 1)'(abs_im_r);

  always_ff @(posedge i_clk) begin
    if (spread_keep_r) begin
      spread_next_r <= spread_hold_r;
      last_done_r   <= last_hold_r;
    end else begin
      spread_next_r <= spread_hold_r - (spread_hold_r >> SPREAD_SHIFT)
          + ((spread_step > (DIFF_W + 1)'(SPREAD_LIMIT)) ? SPREAD_SUM_W'(SPREAD_LIMIT)
          : SPREAD_SUM_W'(spread_step));
      last_done_r <= last_next_r;
    end
  end

  // TURN
  // k is the level of the other axis of each inner axis, signed by the
  // axis' own level, real less imaginary, so the rotation's part of q is
  // 512 phi k. R is read in stage 16, after the write of the symbol before.
  localparam int TURN_K_W = LEVEL_W + 1;
  localparam int TURN_SCALED_W = TURN_IN_W + 4;

  function automatic logic signed [TURN_K_W-1:0] turn_level(logic signed [LEVEL_W-1:0] own,
                                                            logic signed [LEVEL_W-1:0] other);
    return own[LEVEL_W-1] ? -TURN_K_W'(other) : TURN_K_W'(other);
  endfunction

  // The turn over E|d|^2 of the order (10, 20, 42, 82 and 170), as 13 / 128,
  // 13 / 256, 3 / 128, 3 / 256 and 3 / 512, with two fraction bits
  function automatic logic signed [TURN_STEP_W-1:0] turn_step(logic signed [TURN_IN_W-1:0] turn,
                                                              qam_e order);
    logic signed [TURN_SCALED_W-1:0] wide;
    logic signed [TURN_SCALED_W-1:0] thirteen;
    logic signed [TURN_SCALED_W-1:0] three;
    wide = TURN_SCALED_W'(turn);
    thirteen = (wide <<< 3) + (wide <<< 2) + wide;
    three = (wide <<< 1) + wide;
    case (order)
      QAM16:   wide = thirteen >>> 5;
      QAM32:   wide = thirteen >>> 6;
      QAM64:   wide = three >>> 5;
      QAM128:  wide = three >>> 6;
      default: wide = three >>> 7;
    endcase
    if (wide > TURN_SCALED_W'(TURN_LIMIT)) return TURN_STEP_W'(TURN_LIMIT);
    if (wide < -TURN_SCALED_W'(TURN_LIMIT)) return -TURN_STEP_W'(TURN_LIMIT);
    return wide[TURN_STEP_W-1:0];
  endfunction

  logic signed [                 TURN_K_W-1:0] turn_k_r;  // stage 16
  logic signed [                 TURN_K_W-1:0] turn_k;
  logic signed [               TURN_SUM_W-1:0] turn_phi_full;
  logic signed [               TURN_PHI_W-1:0] turn_phi;
  // The fraction bits of the product are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [              TURN_CORR_W-1:0] turn_corr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [TURN_CORR_W-TURN_FRACTION-1:0] turn_corr_r;  // stage 17
  logic signed [                TURN_IN_W-1:0] turn_in_r;
  logic signed [               TURN_SUM_W-1:0] turn_read_r;
  logic signed [              TURN_STEP_W-1:0] turn_step_r;  // stage 18
  logic signed [               TURN_SUM_W-1:0] turn_hold_r;
  logic                                        turn_keep_r;
  logic signed [               TURN_SUM_W-1:0] turn_next_r;  // stage 19
  logic signed [               TURN_SUM_W-1:0] turn_late_r;  // stage 20
  logic signed [               TURN_SUM_W-1:0] turn_out_r;  // stage 21

  always_comb begin
    turn_k = '0;
    if (inner_axis(i_dec_level.re, i_slicer_in.re, i_dec_order)) begin
      turn_k = turn_level(i_dec_level.re, i_dec_level.im);
    end
    if (inner_axis(i_dec_level.im, i_slicer_in.im, i_dec_order)) begin
      turn_k = turn_k - turn_level(i_dec_level.im, i_dec_level.re);
    end
  end

  // stage 16
  always_ff @(posedge i_clk) begin
    turn_k_r <= turn_k;
  end

  assign turn_phi_full = i_turn_sum >>> TURN_SHIFT;
  always_comb begin
    if (turn_phi_full > TURN_SUM_W'(TURN_PHI_MAX)) begin
      turn_phi = TURN_PHI_W'(TURN_PHI_MAX);
    end else if (turn_phi_full < -TURN_SUM_W'(TURN_PHI_MAX)) begin
      turn_phi = -TURN_PHI_W'(TURN_PHI_MAX);
    end else begin
      turn_phi = turn_phi_full[TURN_PHI_W-1:0];
    end
  end
  assign turn_corr = TURN_CORR_W'(turn_phi) * TURN_CORR_W'(turn_k_r);

  // stage 17
  always_ff @(posedge i_clk) begin
    turn_corr_r <= turn_corr[TURN_CORR_W-1:TURN_FRACTION];
    turn_in_r   <= i_turn;
    turn_read_r <= i_turn_sum;
  end

  // stage 18
  always_ff @(posedge i_clk) begin
    turn_step_r <= turn_step(turn_in_r, i_order);
    turn_hold_r <= turn_read_r;
    turn_keep_r <= i_hold;
  end

  // stages 19 to 21
  always_ff @(posedge i_clk) begin
    if (turn_keep_r) begin
      turn_next_r <= turn_hold_r;
    end else begin
      turn_next_r <= turn_hold_r - (turn_hold_r >>> TURN_SHIFT) + TURN_SUM_W'(turn_step_r);
    end
    turn_late_r <= turn_next_r;
    turn_out_r  <= turn_late_r;
  end

  // ERRORS, BOUNDED
  function automatic logic signed [LEVEL_Q_W-1:0] bound_error(logic signed [INNER_SUM_W-1:0] error);
    if (error > INNER_SUM_W'(LEVEL_Q_MAX)) return LEVEL_Q_W'(LEVEL_Q_MAX);
    if (error < -INNER_SUM_W'(LEVEL_Q_MAX)) return -LEVEL_Q_W'(LEVEL_Q_MAX);
    return error[LEVEL_Q_W-1:0];
  endfunction

  logic signed [LEVEL_Q_W-1:0] q_sat;
  logic signed [LEVEL_Q_W-1:0] w_sat;
  logic signed [LEVEL_Q_W-1:0] q_r;
  logic signed [LEVEL_Q_W-1:0] w_r;
  logic        [LEVEL_Q_W-2:0] q_abs_r;
  logic signed [LEVEL_Q_W-1:0] q_late_r[FIRST+2:LAST-1];

  assign q_sat = bound_error(i_sum - INNER_SUM_W'(turn_corr_r));
  assign w_sat = bound_error(outer_r);

  // AVERAGES
  // V and W settle within +-16 LEVEL_Q_MAX, so their sums need no saturation.
  logic signed [LEVEL_SUM_W-1:0] level_read_r;
  logic signed [LEVEL_SUM_W-1:0] level_next_r;
  logic signed [LEVEL_SUM_W-1:0] level_hold_r;
  logic        [LEVEL_SUM_W-1:0] level_magnitude_r;
  logic signed [LEVEL_SUM_W-1:0] level_out_r;
  logic signed [LEVEL_SUM_W-1:0] outer_read_r;
  logic signed [LEVEL_SUM_W-1:0] outer_next_r;
  logic signed [LEVEL_SUM_W-1:0] outer_hold_r;
  logic signed [LEVEL_SUM_W-1:0] outer_out_r;
  logic                          outer_floor_r;  // W above the floor of T_W
  logic                          outer_veto_r;  // W above OUTER_VETO
  logic        [NOISE_SUM_W-1:0] noise_read_r;
  logic        [NOISE_SUM_W-1:0] noise_hold_r;
  logic        [NOISE_SUM_W-1:0] noise_next_r;
  logic        [NOISE_SUM_W-1:0] noise_out_r;
  logic                          noise_keep_r;

  always_ff @(posedge i_clk) begin
    q_r          <= q_sat;
    w_r          <= w_sat;
    level_read_r <= i_level_sum;
    outer_read_r <= i_outer_sum;
    noise_read_r <= i_noise_sum;
  end

  always_ff @(posedge i_clk) begin
    level_next_r      <= level_read_r - (level_read_r >>> LEVEL_AVG_SHIFT) + LEVEL_SUM_W'(q_r);
    outer_next_r      <= outer_read_r - (outer_read_r >>> LEVEL_AVG_SHIFT) + LEVEL_SUM_W'(w_r);
    q_abs_r           <= q_r[LEVEL_Q_W-1] ? (LEVEL_Q_W - 1)'(-q_r) : q_r[LEVEL_Q_W-2:0];
    noise_hold_r      <= noise_read_r;
    noise_keep_r      <= hold_r;
    q_late_r[FIRST+2] <= q_r;
  end

  always_ff @(posedge i_clk) begin
    level_hold_r <= level_next_r;
    level_magnitude_r <= level_next_r[LEVEL_SUM_W-1] ? LEVEL_SUM_W'(-level_next_r) :
        LEVEL_SUM_W'(level_next_r);
    outer_hold_r <= outer_next_r;
    outer_floor_r <= outer_next_r > $signed(outer_floor(order_r[LAST-2]));
    outer_veto_r <= outer_next_r > LEVEL_SUM_W'(OUTER_VETO);
    q_late_r[LAST-1] <= q_late_r[FIRST+2];
    if (noise_keep_r) begin
      noise_next_r <= noise_hold_r;
    end else begin
      noise_next_r <= noise_hold_r - (noise_hold_r >> NOISE_SHIFT) + NOISE_SUM_W'(q_abs_r);
    end
  end

  // TRIGGERS
  // Both thresholds read the noise mean after this symbol's own update. W
  // fires first, toward a lower gain, and V then restarts from this
  // symbol's q. V fires toward a higher gain, or toward a lower one only
  // with W above OUTER_VETO, and otherwise restarts from zero. Neither
  // fires unless it also stands out of the spread D.
  logic     [LEVEL_THRESH_W-1:0] noise_term;
  logic     [OUTER_THRESH_W-1:0] outer_noise;
  logic                          outer_fire;
  logic                          level_above;  // V over its floor and noise term
  logic                          level_clear;  // V out of the spread
  logic                          level_over;
  logic                          level_down;
  trigger_e                      trigger;

  // Ten and twenty times the mean spread, as shifted terms
  logic     [ SPREAD_MEAN_W-1:0] spread_mean;
  logic     [SPREAD_LEVEL_W-1:0] spread_level;
  logic     [SPREAD_OUTER_W-1:0] spread_outer;

  assign spread_mean = spread_next_r[SPREAD_SUM_W-1:SPREAD_SHIFT];
  assign spread_level = (SPREAD_LEVEL_W'(spread_mean) << 3) + (SPREAD_LEVEL_W'(spread_mean) << 1);
  assign spread_outer = (SPREAD_OUTER_W'(spread_mean) << 4) + (SPREAD_OUTER_W'(spread_mean) << 2);

  assign noise_term = level_noise(order_r[LAST-1], noise_next_r[NOISE_SUM_W-1:NOISE_SHIFT]);
  assign outer_noise = OUTER_THRESH_W'(noise_term) << OUTER_NOISE_SHIFT;
  assign outer_fire = run_r[LAST-1] && outer_floor_r && !outer_hold_r[LEVEL_SUM_W-1]
      && OUTER_THRESH_W'(outer_hold_r) > outer_noise
      && SPREAD_OUTER_W'(outer_hold_r) > spread_outer;
  assign level_above = run_r[LAST-1] && LEVEL_THRESH_W'(level_magnitude_r) > noise_term
      && LEVEL_THRESH_W'(level_magnitude_r) > level_floor(
      order_r[LAST-1]
  );
  assign level_clear = SPREAD_LEVEL_W'(level_magnitude_r) > spread_level;
  assign level_over = level_above && level_clear;
  assign level_down = level_hold_r[LEVEL_SUM_W-1];

  always_comb begin
    trigger = TRIGGER_NONE;
    if (outer_fire) begin
      trigger = TRIGGER_LOWER;
    end else if (level_over && !level_down) begin
      trigger = TRIGGER_HIGHER;
    end else if (level_over && outer_veto_r) begin
      trigger = TRIGGER_LOWER;
    end
  end

  always_ff @(posedge i_clk) begin
    o_trigger <= trigger;
    if (!run_r[LAST-1] || (level_over && !outer_fire)) begin
      level_out_r <= '0;
    end else if (outer_fire) begin
      level_out_r <= LEVEL_SUM_W'(q_late_r[LAST-1]);
    end else begin
      level_out_r <= level_hold_r;
    end
    if (!run_r[LAST-1] || trigger != TRIGGER_NONE) begin
      outer_out_r <= '0;
    end else begin
      outer_out_r <= outer_hold_r;
    end
    noise_out_r  <= noise_next_r;
    spread_out_r <= spread_next_r;
    last_out_r   <= last_done_r;
  end

  assign o_valid       = valid_r[LAST];
  assign o_level_sum   = level_out_r;
  assign o_outer_sum   = outer_out_r;
  assign o_noise_sum   = noise_out_r;
  assign o_spread_sum  = spread_out_r;
  assign o_spread_last = last_out_r;
  assign o_turn_sum    = turn_out_r;
  assign o_turn_corr   = turn_corr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic signed [LEVEL_SUM_W:0] level_wide;
  logic signed [LEVEL_SUM_W:0] outer_wide;
  logic        [NOISE_SUM_W:0] noise_wide;

  assign level_wide = (LEVEL_SUM_W + 1)'(level_read_r) - (LEVEL_SUM_W + 1)'(level_read_r >>> LEVEL_AVG_SHIFT)
      + (LEVEL_SUM_W + 1)'(q_r);
  assign outer_wide = (LEVEL_SUM_W + 1)'(outer_read_r) - (LEVEL_SUM_W + 1)'(outer_read_r >>> LEVEL_AVG_SHIFT)
      + (LEVEL_SUM_W + 1)'(w_r);
  assign noise_wide = (NOISE_SUM_W + 1)'(noise_hold_r) - (NOISE_SUM_W + 1)'(noise_hold_r >> NOISE_SHIFT)
      + (NOISE_SUM_W + 1)'(q_abs_r);

  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[FIRST+1] |-> level_wide[LEVEL_SUM_W] == level_wide[LEVEL_SUM_W-1])
  else $error("dh_eq_level: V out of its range");

  a_outer_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[FIRST+1] |-> outer_wide[LEVEL_SUM_W] == outer_wide[LEVEL_SUM_W-1])
  else $error("dh_eq_level: W out of its range");

  a_noise_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[FIRST+2] |-> !noise_wide[NOISE_SUM_W])
  else $error("dh_eq_level: N out of its range");

  logic signed [TURN_SUM_W:0] turn_wide;

  assign turn_wide = (TURN_SUM_W + 1)'(turn_hold_r) - (TURN_SUM_W + 1)'(turn_hold_r >>> TURN_SHIFT)
      + (TURN_SUM_W + 1)'(turn_step_r);

  a_turn_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[FIRST+1] |-> turn_wide[TURN_SUM_W] == turn_wide[TURN_SUM_W-1])
  else $error("dh_eq_level: R out of its range");

  a_trigger_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trigger != TRIGGER_NONE |-> o_valid && o_outer_sum == '0)
  else $error("dh_eq_level: trigger without a running symbol");
`endif

endmodule
