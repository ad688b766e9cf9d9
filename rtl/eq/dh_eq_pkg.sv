// Formats, constants and context layout of the equalizer stage.
package dh_eq_pkg;

  import dh_pkg::*;

  // TAPS AND DELAY LINE
  localparam int NUM_TAPS = 32;
  localparam int LANES = 16;  // taps handled per cycle of a sweep
  localparam int CENTRE_TAP = 16;  // initialised to one
  localparam int FB_TAPS = 8;  // decision-feedback taps at T, on decisions n-1 .. n-8
  localparam int LMS_DELAY = 4;  // symbols between a filter output and its tap update
  localparam int MAX_OFFSET = 2;  // samples written between a completion and the last read
  localparam int LINE_LEN = NUM_TAPS + 2 * LMS_DELAY + MAX_OFFSET;
  localparam int DEC_RING = 16;
  localparam int COUNT_W = $clog2(DEC_RING);

  // NUMBER FORMATS
  localparam int TAP_W = 20;  // Q2.18
  localparam int TAP_ONE = 1 << 18;
  localparam int COEF_W = 16;  // Q2.14, the tap as the multipliers see it
  localparam int COEF_SHIFT = TAP_W - COEF_W;
  localparam int PRE_W = 17;  // pre-added multiplier operand
  localparam int PROD_W = 2 * PRE_W;
  localparam int PROD_DROP = 6;  // low bits dropped from each filter product
  localparam int TERM_W = PROD_W - PROD_DROP;
  localparam int TREE_W = TERM_W + 4;  // sum of 16 lanes
  localparam int ACC_W = TREE_W + 2;  // sum of four lane sums
  localparam int OUT_SHIFT = 14 - PROD_DROP;  // accumulator to slicer input
  localparam int DELTA_W = PROD_W + 1;
  localparam int LEVEL_SHIFT = 9;  // one decision level unit is 512 LSBs
  localparam int LEVEL_W = 5;
  localparam int ERR_W = 16;
  localparam int PERR_SHIFT = 3;  // decision-directed phase detector
  localparam int NDA_W = 8;  // fourth-power detector operands, saturated to +-127
  localparam int CMA_SQ_SHIFT = 14;
  localparam int STEP_W = 5;
  localparam int OVERLOAD_ERROR = 2 << LEVEL_SHIFT;  // two levels, on either axis

  // LOCK DETECTOR
  // Decision error power in units of 2^-14 level squared (16 LSBs squared),
  // averaged with a leak of 2^-8 per symbol.
  localparam int POWER_SHIFT = 4;  // slicer LSBs squared to power units
  localparam int POWER_W = 20;  // per-symbol power, saturated
  localparam int AVG_SHIFT = 8;
  localparam int AVG_W = POWER_W + AVG_SHIFT;  // average times 2^AVG_SHIFT
  localparam logic [AVG_W-1:0] AVG_FRESH = AVG_W'(16'hFFFF) << AVG_SHIFT;
  localparam int WEIGHTED_W = POWER_W + 1;

  // PHASE LOOP
  localparam int THETA_W = 32;  // rotator phase, 2^-32 cycle
  localparam int FREQ_W = 29;  // 2^-32 cycle per T/2 sample, within +-FREQ_MAX
  localparam int FREQ_MAX = 1 << 27;
  localparam int OFFLOAD_SLOW = 3;  // added to the offload shift
  localparam int STEP_MAX = 1 << 28;  // integral step bound
  localparam int GAIN_POINT = 20;  // loop gains are mantissa x 2^(GAIN_POINT - shift)
  localparam int INDEX_W = 10;  // table phase, 1,024 steps per cycle
  localparam int TRIG_W = 17;  // cosine and sine, one is 2^15
  localparam int PHASE_RING = 4;  // indices of the rotator, at n mod 4
  localparam int LOOP_ERR_W = 20;  // detector output after the order scaling
  localparam int FOFF_W = 24;  // offload post, the derotator's F units
  localparam int PHASE_AVG_W = 32;  // lock figure of the loop, signed
  localparam int PHASE_AVG_SHIFT = 10;
  localparam int ADVANCE_SHIFT = 7;  // average of the phase advance that starts the narrow gear
  localparam int SETTLE_W = 9;  // the narrow gear waits 2^SETTLE_W - 1 symbols of carrier_track
  localparam logic [SETTLE_W-1:0] SETTLE_LAST = SETTLE_W'((1 << SETTLE_W) - 2);  // the trial's last symbol
  localparam int GEAR_ENTER = 640 << PHASE_AVG_SHIFT;  // narrow gear at or above
  localparam int GEAR_EXIT = 320 << PHASE_AVG_SHIFT;  // wide gear below
  localparam int QUAD_SHIFT = 8;  // fourth power to NDA_W bits for the frequency term
  localparam int QUAD_ERR_W = 2 * NDA_W + 1;
  localparam logic [3:0] FLL_MANTISSA = 4'd8;  // frequency term gain, mantissa and shift
  localparam logic [4:0] FLL_SHIFT = 5'd12;

  // RING WEIGHTS AT 32- AND 128-QAM
  localparam int RING_Q2_W = 16;  // |q|^2 of the detector operands
  localparam int RING_MEAN_SHIFT = 10;  // leak of the mean |q|^2 of each parity
  localparam int RING_MEAN_W = RING_Q2_W + RING_MEAN_SHIFT - 1;
  localparam int RING_REF_W = RING_MEAN_W - RING_MEAN_SHIFT;
  localparam int RING_COUNT_W = 10;  // symbols between two checks of the mean
  localparam int RING_QUAD_SHIFT = 6;  // weighted fourth power to NDA_W bits
  // Fresh mean: the nominal mean |q|^2 of both cross orders to within 1.3%
  localparam int RING_REF_FRESH = 5184;

  // Largest change of the mean at a check that still counts as settled, about 0.1 dB
  function automatic logic [RING_REF_W-1:0] ring_settle_limit(logic [RING_REF_W-1:0] mean);
    return (mean >> 6) + (mean >> 7);
  endfunction

  // LEVEL-STEP HOLD
  // Own span of 32 samples, matched filter 40 and interpolator prototype 16,
  // then the amplitude restore
  localparam int RESTORE_SAMPLES = 48;  // the last 24 symbols of the hold
  localparam int HOLD_SPAN = 88 + RESTORE_SAMPLES;
  localparam int HOLD_W = 8;

  // SLICER GAIN
  localparam int GAIN_W = 20;  // Q2.18, one is 2^18
  localparam int GAIN_ONE = 1 << 18;
  localparam int GAIN_MIN = 1 << 17;
  localparam int GAIN_MAX = (1 << 19) - 16;  // applied gain stays below two
  localparam int GAIN_APPLY_W = 16;  // Q2.14, the gain as the rotator takes it
  localparam int GAIN_APPLY_SHIFT = GAIN_W - GAIN_APPLY_W;
  localparam int GAIN_LEAK_SHIFT = 10;
  localparam int GAIN_INNER = 3;  // levels the restore reads
  localparam int TRACK_W = 9;  // symbols of gain tracking after a restore
  localparam int LEAK_MAX = 4;  // largest leak step, in gain LSBs per symbol

  // LEVEL DETECTOR
  // A leaky average V of the inner error sum q against the larger of a floor
  // of the order and a multiple of the noise mean N of |q|, and a leaky
  // average W of the outer error w. Both must also stand out of D, the mean
  // change of the level-normalized inner error from one inner axis to the
  // next, which a spread of the errors raises and a gain error does not. A
  // trigger holds the channel itself for SELF_HOLD symbols, from LEVEL_DELAY
  // symbols on.
  localparam int LEVEL_AVG_SHIFT = 4;  // leak of V, 2^-4 per symbol
  localparam int NOISE_SHIFT = 10;  // leak of N, 2^-10 per symbol
  localparam int LEVEL_Q_MAX = 2047;  // q saturated to +-LEVEL_Q_MAX
  localparam int LEVEL_Q_W = 12;  // q, signed
  localparam int LEVEL_SUM_W = 16;  // V, signed
  localparam int NOISE_SUM_W = 21;  // N
  localparam int NOISE_MEAN_W = NOISE_SUM_W - NOISE_SHIFT;
  localparam int LEVEL_THRESH_W = NOISE_MEAN_W + 6;  // up to 40 times the mean
  localparam int OUTER_NOISE_SHIFT = 2;  // outer threshold over the noise term of V
  localparam int OUTER_THRESH_W = LEVEL_THRESH_W + OUTER_NOISE_SHIFT;
  localparam int OUTER_VETO = 1024;  // W that a trigger of V toward a lower gain needs
  localparam int SPREAD_SHIFT = 7;  // leak of D, 2^-7 per symbol
  localparam int SPREAD_LIMIT = 4095;  // spread of one symbol, both axes
  localparam int SPREAD_STEP_W = $clog2(SPREAD_LIMIT + 1);
  localparam int SPREAD_SUM_W = SPREAD_STEP_W + SPREAD_SHIFT;  // D
  localparam int SPREAD_MEAN_W = SPREAD_SUM_W - SPREAD_SHIFT;
  localparam int SPREAD_LEVEL_W = SPREAD_MEAN_W + 4;  // ten times the mean, for V
  localparam int SPREAD_OUTER_W = SPREAD_MEAN_W + 5;  // twenty times the mean, for W
  localparam int SELF_ERROR_LIMIT = 512;  // error sum of a self-restore bounded to +-this

  // TURN OF THE DECISIONS
  // R averages the turn zim dre - zre dim of the decisions over E|d|^2, which
  // a rotation by phi makes 512 phi with two fraction bits. Each inner axis
  // of q then loses the part that the rotation gives it from the level of the
  // other axis, so the phase loop's lag on a carrier ramp does not reach V.
  localparam int TURN_SHIFT = 4;  // leak of R, 2^-4 per symbol
  localparam int TURN_LIMIT = 4095;  // turn of one symbol over E|d|^2
  localparam int TURN_STEP_W = 13;  // the same, signed
  localparam int TURN_SUM_W = TURN_STEP_W + TURN_SHIFT + 1;  // R, signed
  localparam int TURN_PHI_MAX = 127;  // 512 phi bounded, quarter LSBs
  localparam int TURN_PHI_W = 8;
  localparam int TURN_FRACTION = 2;  // fraction bits of 512 phi
  localparam int TURN_CORR_W = TURN_PHI_W + LEVEL_W + 1;  // both axes' parts, quarter LSBs
  localparam int TURN_PART_W = TURN_CORR_W - TURN_FRACTION;  // the same, whole LSBs

  // LOOP ERROR MEAN
  // E_m averages the decision-directed loop error of the symbols not held, and
  // a symbol in a level step's hold span feeds the loop E_m / 2^LOOP_MEAN_SHIFT.
  localparam int LOOP_MEAN_SHIFT = 8;  // leak of E_m, 2^-8 per symbol
  localparam int LOOP_MEAN_W = LOOP_ERR_W + LOOP_MEAN_SHIFT;  // E_m, signed
  localparam int LEVEL_DELAY = 4;  // symbols from a trigger to the first self-held symbol
  localparam int SELF_HOLD = 24;  // symbols of a self-hold
  localparam int SELF_HOLD_W = 5;
  localparam int GAIN_BEFORE_SHIFT = 4;  // gain before a self-restore, a / 16
  localparam int GAIN_BEFORE_W = GAIN_W - GAIN_BEFORE_SHIFT - 1;
  localparam int FIGURE_CAP = 4096 << AVG_SHIFT;  // A_p at the start of a hold
  localparam int INNER_SUM_W = SAMPLE_W + 3;  // q of one symbol, both axes

  // Floor of the threshold, an amplitude error of 0.35 dB on a clean channel
  function automatic logic [LEVEL_THRESH_W-1:0] level_floor(qam_e order);
    case (order)
      QAM16:        return LEVEL_THRESH_W'(1344);
      QAM32, QAM64: return LEVEL_THRESH_W'(672);
      default:      return LEVEL_THRESH_W'(336);
    endcase
  endfunction

  // Noise term of the threshold, 24, 28, 28, 34 and 40 times the mean |q|,
  // as the sum of two shifted terms
  function automatic logic [LEVEL_THRESH_W-1:0] level_noise(qam_e order,
                                                            logic [NOISE_MEAN_W-1:0] mean);
    logic [LEVEL_THRESH_W-1:0] wide;
    wide = LEVEL_THRESH_W'(mean);
    case (order)
      QAM16:        return (wide << 4) + (wide << 3);
      QAM32, QAM64: return (wide << 5) - (wide << 2);
      QAM128:       return (wide << 5) + (wide << 1);
      default:      return (wide << 5) + (wide << 3);
    endcase
  endfunction

  // Floor of the outer threshold
  function automatic logic [LEVEL_SUM_W-1:0] outer_floor(qam_e order);
    case (order)
      QAM16, QAM32:  return LEVEL_SUM_W'(4096);
      QAM64, QAM128: return LEVEL_SUM_W'(3072);
      default:       return LEVEL_SUM_W'(2048);
    endcase
  endfunction

  // Trigger of one symbol, its direction in the low bit
  typedef enum logic [1:0] {
    TRIGGER_NONE   = 2'b00,
    TRIGGER_LOWER  = 2'b10,  // toward a lower slicer gain
    TRIGGER_HIGHER = 2'b11
  } trigger_e;

  // LMS symbols before the phase loop takes the decision-directed detector
  localparam int LMS_AGE_W = 10;
  // A constant-modulus spell keeps the hand-over while the LMS count, stepped
  // down by SPELL_STEP a symbol, lasts and each slot starts from a figure
  // below HANDOVER_KEEP (half a level squared).
  localparam int SPELL_STEP = 8;
  localparam int HANDOVER_KEEP = 8192;

  typedef enum logic [2:0] {
    GAIN_NONE,
    GAIN_FAST,   // first half of the restore, step 2^-3
    GAIN_SLOW,   // second half, 2^-5
    GAIN_TRACK,  // after the restore, 2^-6 and the leak
    GAIN_LEAK    // the leak alone
  } gain_step_e;

  typedef logic [GAIN_W-1:0] slicer_gain_t;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [TREE_W-1:0] tree_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } tap_t;

  typedef struct packed {
    logic signed [LEVEL_W-1:0] re;
    logic signed [LEVEL_W-1:0] im;
  } level_t;

  typedef struct packed {
    logic signed [ERR_W-1:0] re;
    logic signed [ERR_W-1:0] im;
  } err_t;

  typedef struct packed {
    logic signed [DELTA_W-1:0] re;
    logic signed [DELTA_W-1:0] im;
  } delta_t;

  // Feedback sum in units of 2^-14 x level, 1,024 x this at the slicer sum
  localparam int FB_PROD_W = COEF_W + LEVEL_W;
  localparam int FB_SUM_W = FB_PROD_W + 4;
  localparam int TURN_IN_W = FB_PROD_W + 2;  // zim dre - zre dim of a decision
  localparam int FB_SCALE = 10;

  typedef struct packed {
    logic signed [FB_SUM_W-1:0] re;
    logic signed [FB_SUM_W-1:0] im;
  } fb_sum_t;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic signed [TRIG_W-1:0] cos;
    logic signed [TRIG_W-1:0] sin;
  } trig_t;

  // PHASE LOOP STATE AND SETTINGS
  typedef struct packed {
    logic signed [NDA_W-1:0] re;
    logic signed [NDA_W-1:0] im;
  } quad_t;

  typedef struct packed {
    logic [1:0][RING_MEAN_W-1:0]   ring_mean;     // mean |q|^2 of even and odd symbols
    logic [RING_REF_W-1:0]         ring_ref;      // mean at the last check
    logic [RING_COUNT_W-1:0]       ring_count;    // symbols since the last check
    logic                          ring_settled;  // mean within 0.1 dB over the last window
    logic                          frozen;        // f held after a fallback
    logic                          lms_last;      // the symbol before ran LMS
    quad_t                         quad;          // fourth power of the symbol before
    logic signed [PHASE_AVG_W-1:0] phase_avg;     // lock figure
    logic                          narrow;        // gear
    logic [SETTLE_W-1:0]           settle;        // symbols with the band-edge loop open
    logic signed [FREQ_W:0]        advance;       // f + dP / 2 averaged in the wide gear
    logic signed [FREQ_W-1:0]      freq;
    logic [THETA_W-1:0]            theta;
  } phase_state_t;

  typedef struct packed {
    logic       run;            // carrier_enable, and the equalizer in CMA or LMS
    logic       offload;        // run and carrier_track
    logic [4:0] offload_shift;
    gain_t      wide;
    gain_t      narrow;
    gain_t      track;
  } phase_set_t;

  // CONTEXT OF ONE CHANNEL
  typedef struct packed {
    logic signed [LOOP_MEAN_W-1:0] loop_mean;      // loop error mean E_m
    logic signed [TURN_SUM_W-1:0]  turn_sum;       // turn average R
    logic [SPREAD_SUM_W-1:0]       spread_sum;     // spread average D
    logic signed [LEVEL_Q_W-1:0]   spread_last;    // last level-normalized inner error
    logic                          handed;         // decision-directed phase detector
    logic [LMS_AGE_W-1:0]          lms_age;        // LMS symbols since the switch, saturating
    logic [TRACK_W-1:0]            track;          // symbols of gain tracking left
    slicer_gain_t [PHASE_RING-1:0] gain;           // slicer gain after symbol n at n mod 4
    logic [GAIN_BEFORE_W-1:0]      gain_before;    // gain before the self-restore, b
    logic                          revert;         // b is valid, r
    logic                          self_moved;     // a self-restore since b or the last revert
    logic [SELF_HOLD_W-1:0]        self_hold;      // self-held symbols left, s
    logic                          self_up;        // the self-hold raises the gain, u
    trigger_e [LEVEL_DELAY-1:0]    level_trigger;  // trigger of symbol n at n mod 4
    logic signed [LEVEL_SUM_W-1:0] level_sum;      // level average V
    logic signed [LEVEL_SUM_W-1:0] outer_sum;      // outer average W
    logic [NOISE_SUM_W-1:0]        noise_sum;      // noise mean N
    logic [AVG_W-1:0]              avg;            // decision error power average
    logic                          held;           // a held symbol in the slot
    logic [HOLD_W-1:0]             hold_count;     // samples left of a level step's span
    phase_state_t                  phase;          // phase loop
    index_t [PHASE_RING-1:0]       phase_index;    // rotator index for symbol n + 3 at n mod 4
    eq_mode_e [LMS_DELAY-1:0]      err_mode;       // mode in which each stored error was made
    logic [COUNT_W-1:0]            count;          // symbols since the channel started, modulo 16
    err_t [LMS_DELAY-1:0]          err_rot;        // error of symbol n at n mod 4, slicer side
    err_t [LMS_DELAY-1:0]          err_ff;         // the same, rotated back
    level_t [DEC_RING-1:0]         dec;            // decision of symbol n at n mod 16
    tap_t [FB_TAPS-1:0]            fb_taps;        // fb_taps[k-1] weighs the decision of n-k
    tap_t [NUM_TAPS-1:0]           taps;
    cplx_t [LINE_LEN-1:0]          line;           // line[0] is the newest sample
  } eq_ctx_t;

  localparam int CTX_W = $bits(eq_ctx_t);

  // SYMBOL IN FLIGHT
  typedef struct packed {
    chan_t              chan;
    epoch_t             epoch;
    qam_e               order;
    logic               dfe;
    eq_mode_e           eq_mode;
    logic [STEP_W-1:0]  step;       // tap update step 2^-step in level units
    logic [COUNT_W-1:0] count;
    logic               held;       // level-step hold or self-hold
    gain_step_e         gain_step;
    logic               revert;     // the gain update starts from b
    logic               keep_gain;  // the gain update stores b
    logic               bound;      // self-restore, error sum bounded
    logic               raise;      // self-restore toward a higher gain
    logic               cap;        // A_p capped, the start of a hold
    logic               phase_dd;   // decision-directed phase detector and gains
    logic               fb_keep;    // feedback kept in constant modulus
    logic               first;      // first symbol of its slot
  } sym_desc_t;
  localparam int CTX_WORD_W = 512;
  localparam string CTX_MACRO = "fakeram7_64x256";

  function automatic eq_ctx_t fresh_ctx();
    eq_ctx_t ctx;
    ctx = '0;
    ctx.avg = AVG_FRESH;
    ctx.lms_age = '1;
    for (int i = 0; i < PHASE_RING; i++) begin
      ctx.gain[i] = GAIN_W'(GAIN_ONE);
    end
    ctx.taps[CENTRE_TAP].re = TAP_W'(TAP_ONE);
    ctx.phase.ring_mean = {2{RING_MEAN_W'(RING_REF_FRESH) << RING_MEAN_SHIFT}};
    ctx.phase.ring_ref = RING_REF_W'(RING_REF_FRESH);
    return ctx;
  endfunction

  // PER-ORDER CONSTANTS
  // Largest level on each axis.
  function automatic logic [LEVEL_W-1:0] level_limit(qam_e order);
    case (order)
      QAM16:   return 5'd3;
      QAM32:   return 5'd5;
      QAM64:   return 5'd7;
      QAM128:  return 5'd11;
      default: return 5'd15;
    endcase
  endfunction

  // Largest level of the other axis inside a missing corner of a cross constellation.
  function automatic logic [LEVEL_W-1:0] corner_limit(qam_e order);
    case (order)
      QAM32:   return 5'd3;
      QAM128:  return 5'd7;
      default: return level_limit(order);
    endcase
  endfunction

  // Constant-modulus radius E|a|^4 / E|a|^2 in level units, times 16.
  function automatic logic [15:0] cma_radius(qam_e order);
    case (order)
      QAM16:   return 16'd211;
      QAM32:   return 16'd419;
      QAM64:   return 16'd928;
      QAM128:  return 16'd1762;
      default: return 16'd3795;
    endcase
  endfunction

  // Squared modulus, in level units, two levels beyond the outermost point.
  // Constant modulus drops a symbol past it, a test that a rotating
  // constellation passes at every phase.
  function automatic logic [9:0] overload_modulus(qam_e order);
    case (order)
      QAM16:   return 10'd39;
      QAM32:   return 10'd62;
      QAM64:   return 10'd142;
      QAM128:  return 10'd227;
      default: return 10'd539;
    endcase
  endfunction

  function automatic logic [3:0] cma_err_shift(qam_e order);
    case (order)
      QAM16:   return 4'd8;
      QAM32:   return 4'd9;
      QAM64:   return 4'd10;
      QAM128:  return 4'd11;
      default: return 4'd12;
    endcase
  endfunction

  // Step size 2^-shift in level units. A field value of zero keeps the
  // built-in shift of the order.
  function automatic logic [STEP_W-1:0] step_shift(
      qam_e order, eq_mode_e eq_mode, logic [STEP_W-1:0] cma_step, logic [STEP_W-1:0] lms_step);
    logic [STEP_W-1:0] shift;
    case (order)
      QAM16:   shift = 5'd12;
      QAM32:   shift = 5'd13;
      QAM64:   shift = 5'd14;
      QAM128:  shift = 5'd15;
      default: shift = 5'd16;
    endcase
    if (eq_mode == EQ_CMA) begin
      return (cma_step != '0) ? cma_step : shift + 5'd2;
    end
    return (lms_step != '0) ? lms_step : shift;
  endfunction

  // Leaky average of the decision error power, one symbol
  function automatic logic [AVG_W-1:0] average_step(logic [AVG_W-1:0] avg,
                                                    logic [POWER_W-1:0] power);
    return avg - (avg >> AVG_SHIFT) + AVG_W'(power);
  endfunction

  // Lock figure weighted by order: twice the power up to 64-QAM, 1.5 times at
  // 128-QAM and the power itself at 256-QAM
  function automatic logic [WEIGHTED_W-1:0] weigh_figure(logic [POWER_W-1:0] power, qam_e order);
    case (order)
      QAM16, QAM32, QAM64: return {power, 1'b0};
      QAM128:              return WEIGHTED_W'(power) + WEIGHTED_W'(power >> 1);
      default:             return WEIGHTED_W'(power);
    endcase
  endfunction

  function automatic logic cross_order(qam_e order);
    return order inside {QAM32, QAM128};
  endfunction

  // Scaling of the plain fourth-power error and lock input to one slope
  function automatic logic [2:0] nda_order_shift(qam_e order);
    case (order)
      QAM32:   return 3'd2;
      QAM128:  return 3'd2;
      default: return 3'd0;
    endcase
  endfunction

  // Slower gears at the cross orders, whose detector gain is highest on
  // clean rings
  function automatic logic [1:0] gear_shift(qam_e order, logic narrow);
    if (cross_order(order)) return narrow ? 2'd2 : 2'd1;
    return 2'd0;
  endfunction

  // Frequency term gain shift beyond FLL_SHIFT
  function automatic logic [2:0] fll_slow(qam_e order);
    case (order)
      QAM32:   return 3'd5;
      QAM128:  return 3'd4;
      default: return 3'd0;
    endcase
  endfunction

  // Slicer input to the fourth-power detector's NDA_W bits, rounded
  function automatic logic [3:0] nda_input_shift(qam_e order);
    case (order)
      QAM16, QAM32:  return 4'd5;
      QAM64, QAM128: return 4'd6;
      default:       return 4'd7;
    endcase
  endfunction

  // Squares and cross product of the operands to NDA_W bits
  function automatic logic [2:0] nda_product_shift(qam_e order);
    return cross_order(order) ? 3'd7 : 3'd6;
  endfunction

  // Reset values of EQ_STEP and EQ_THRESH
  localparam logic [4:0] CMA_STEP_RESET = 5'd0;
  localparam logic [4:0] LMS_STEP_RESET = 5'd0;
  localparam logic [15:0] EQ_ENTER_RESET = 16'd12288;  // 0.75 level squared
  localparam logic [15:0] EQ_EXIT_RESET = 16'd16384;  // one level squared
  // Decision-directed gear of the phase loop
  localparam gain_t CARRIER_GAIN_TRK_RESET = '{4'd13, 5'd13, 4'd11, 5'd20};
  localparam gain_t PHASE_GAIN_WIDE_RESET = '{4'd6, 5'd7, 4'd7, 5'd13};
  localparam gain_t PHASE_GAIN_NARROW_RESET = '{4'd8, 5'd10, 4'd12, 5'd19};
  localparam logic [4:0] OFFLOAD_SHIFT_RESET = 5'd10;

endpackage
