// Formats and context layout of the interpolator and timing detector.
package dh_interp_pkg;

  import dh_pkg::*;
  import dh_interp_coef_pkg::*;

  // NCO
  localparam int PHASE_W = RATIO_W;  // fractional position on the output grid, Q0.24
  localparam int ADV_W = RATIO_W + 1;  // advance per input sample, 0 .. 1.0 inclusive
  localparam logic [ADV_W-1:0] ADV_MAX = ADV_W'(1) << RATIO_W;
  localparam int PEND_W = 28;  // carried phase step and proportional sum, Q3.24
  localparam int TIM_W = 24;  // mailbox words
  localparam int GAIN_W = 16;  // ratio bits used as the Farrow gain

  // FARROW DATAPATH
  localparam int U_W = 18;  // u and its powers, scaled 2^U_FRAC
  localparam int W_W = 18;  // tap weights, scaled 2^W_FRAC
  localparam int XR_W = 18;  // input times gain, scaled 2^XR_FRAC
  localparam int XR_FRAC = 17;
  localparam int ACC_W = 22;  // accumulators, scaled 2^ACC_FRAC
  localparam int ACC_FRAC = 19;

  localparam int WEIGHTS_DEPTH = 5;  // cycles from a sample to its tap weights

  typedef logic signed [W_W-1:0] weight_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // OUTPUT INDEX
  // Interpolant k is formed from the first wrap at k = 1 - TAPS / 2, and the
  // first ones to leave are from FIRST_OUTPUT on. The ones before are formed
  // and dropped, so that a longer prototype leaves the output sequence alone.
  localparam int FIRST_OUTPUT = -4;
  localparam int FIRST_WRAP = 1 - TAPS / 2;
  localparam int WARMUP = FIRST_OUTPUT - FIRST_WRAP;
  localparam int WARM_W = (WARMUP > 0) ? $clog2(WARMUP + 1) : 1;

  typedef struct packed {
    acc_t [TAPS-1:0]          acc_re;
    acc_t [TAPS-1:0]          acc_im;
    logic signed [PEND_W-1:0] pending;  // phase step still to apply
    logic [PHASE_W-1:0]       phase;
    logic                     on_time;  // the next interpolant is a symbol sample
    logic [WARM_W-1:0]        warm;     // interpolants still to drop after a start
  } interp_ctx_t;

  localparam int INTERP_CTX_W = $bits(interp_ctx_t);

  // TIMING DETECTOR
  localparam int ERR_W = 18;  // Gardner error, scaled 2^ERR_FRAC
  localparam int ERR_FRAC = 16;
  localparam int INTEG_W = 32;  // loop integrator, 2^-32 per input sample
  localparam int MANT_W = 4;  // gain mantissa of gain_t

  // ACQUISITION PRE-FILTER AND INTEGRATOR LIMIT
  localparam int PRE_HISTORY = 8;  // past derotator samples of the 9-tap low-pass
  localparam int PRE_LATENCY = 4;  // cycles from the detector's front to the filtered sample
  localparam int LIMIT_W = 8;  // TIMING_LIMIT.BOUND, in units of 2^-14 of the ratio (61 ppm)
  localparam int LIMIT_SHIFT = 6;  // ratio x BOUND / 2^6 is the bound in 2^-32 per input sample
  localparam logic [LIMIT_W-1:0] TIMING_LIMIT_RESET = 8'd98;  // 5,981 ppm
  localparam int REST_W = 10;  // errors on the limit without a good lock verdict, 2^REST_W

  // Reset values of TIMING_GAIN_ACQ and TIMING_GAIN_TRK. Kp = mantissa x 2^-shift
  // in output intervals per unit error, Ki likewise per input sample.
  localparam gain_t TIMING_GAIN_ACQ_RESET = '{
      kp_mantissa: 4'd4,
      kp_shift: 5'd2,
      ki_mantissa: 4'd4,
      ki_shift: 5'd9
  };
  localparam gain_t TIMING_GAIN_TRK_RESET = '{
      kp_mantissa: 4'd4,
      kp_shift: 5'd5,
      ki_mantissa: 4'd4,
      ki_shift: 5'd13
  };

  // TIMING LOCK DETECTOR
  // The figure is the contrast (on - mid) / (on + mid) between the summed powers
  // of on-time and midpoint samples over the last four sub-windows of on-time
  // samples. Each sub-window keeps its sum and difference, cut by LOCK_KEEP_SHIFT.
  localparam int LOCK_SUB_LOG2 = 11;  // on-time samples per sub-window
  localparam int LOCK_SUBS = 4;  // sub-windows in the figure
  localparam int LOCK_WINDOW_LOG2 = LOCK_SUB_LOG2 + $clog2(LOCK_SUBS);  // samples in the figure
  localparam int LOCK_SUBS_W = $clog2(LOCK_SUBS + 1);
  localparam int LOCK_SLOT_W = $clog2(LOCK_SUBS);
  localparam int LOCK_SAMPLE_W = 8;  // sample bits 14 .. 7, saturated
  localparam int LOCK_POWER_W = 2 * LOCK_SAMPLE_W - 1;  // re^2 + im^2
  localparam int LOCK_SUM_W = LOCK_POWER_W + LOCK_SUB_LOG2 + 1;  // on + mid, and on - mid
  localparam int LOCK_KEEP_SHIFT = 10;
  localparam int LOCK_KEEP_W = LOCK_SUM_W - LOCK_KEEP_SHIFT;
  localparam int LOCK_GOOD_SHIFT = 6;  // good above a contrast of 2^-6
  localparam int LOCK_BAD_SHIFT = 8;  // bad at or below 2^-8

  // LEVEL-STEP HOLD
  // T/2 samples that still carry a flagged AGC sample after the flag: the
  // interpolator's 16 output intervals and the matched filter's 40 more taps.
  localparam int MF_HISTORY = 40;  // matched-filter taps behind the newest sample
  localparam int TED_HOLD_SPAN = TAPS + MF_HISTORY;
  localparam int TED_HOLD_W = $clog2(TED_HOLD_SPAN + 1);

  typedef struct packed {
    logic [LOCK_KEEP_W-1:0]        sum;
    logic signed [LOCK_KEEP_W-1:0] diff;
  } lock_keep_t;

  typedef struct packed {
    cplx_t prev;  // last on-time sample
    cplx_t mid;  // midpoint after it
    logic have_prev;
    logic have_mid;
    logic signed [INTEG_W-1:0] integ;
    logic [REST_W-1:0] rest;  // errors on the integrator limit since a good verdict
    cplx_t [PRE_HISTORY-1:0] line;  // pre-filter delay line, newest first
    logic hist_track;  // prev and mid came from the matched filter
    logic [TED_HOLD_W-1:0] hold;  // samples still held after the flag
    logic [LOCK_SUB_LOG2-1:0] lock_count;  // on-time samples in the sub-window
    logic [LOCK_SUBS_W-1:0] lock_subs;  // complete sub-windows kept, up to 4
    logic [LOCK_SLOT_W-1:0] lock_slot;  // keep that the next sub-window replaces
    logic [LOCK_SUM_W-1:0] lock_sum;  // on + mid power of the sub-window
    logic signed [LOCK_SUM_W-1:0] lock_diff;  // on - mid power of the sub-window
  } ted_ctx_t;

  localparam int TED_CTX_W = $bits(ted_ctx_t);

endpackage
