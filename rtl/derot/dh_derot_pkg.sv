// Formats, loop gains, lock windows and context layout of the derotator.
package dh_derot_pkg;

  import dh_pkg::*;

  localparam int PHASE_W = CFREQ_W;  // carrier phase, unsigned Q0.24 cycles
  localparam int FREQ_W = 32;  // loop frequency, signed Q0.32 cycles per T/2 sample
  localparam int INDEX_W = 10;  // table phase, 1,024 steps per cycle
  localparam int TRIG_W = 16;  // cosine and sine, signed Q1.15
  localparam int PROD_W = SAMPLE_W + TRIG_W;
  localparam int FOFF_W = 24;  // offload post, signed Q0.32 step of F
  localparam int OFFLOAD_W = 28;  // mailbox sum, saturating
  localparam int OFFLOAD_COUNT_W = 5;  // mailbox count, saturating
  localparam int ORDER_SHIFT_W = 4;

  // FREQUENCY DETECTOR
  localparam int SAMPLE_Q_W = 8;  // detector input, rounded and saturated
  localparam int SAMPLE_Q_MAX = (1 << (SAMPLE_Q_W - 1)) - 1;
  localparam int EDGE_TAPS = 14;  // band-edge window, newest sample first
  localparam int LINE_LEN = EDGE_TAPS - 1;  // samples kept between slots
  localparam int EDGE_W = 13;  // even and odd sums
  localparam int ODD_SHIFT = 4;  // odd sum rounded to SAMPLE_Q_W bits
  localparam int FD_W = EDGE_W + SAMPLE_Q_W + 2;  // one detector output, after the order shift
  localparam int FSUM_W = 32;  // sum over the outputs of one slot
  localparam int AVG_FRAC = 4;  // fraction bits of the lock average
  localparam int AVG_W = FD_W + AVG_FRAC;
  localparam int AVG_SHIFT = 11;  // lock average, 2^-11 per output
  localparam int SETTLE_W = AVG_SHIFT + 2;  // outputs seen, up to 2^(AVG_SHIFT+1)
  localparam int FINE_SHIFT = 3;  // frequency gain divided by 8 once locked

  // LEVEL-STEP HOLD
  // After the flag ends, outputs stay held while the interpolator's 16 output
  // intervals and the 13 older samples of the window still reach back to a
  // flagged sample.
  localparam int INTERP_SPAN = 16;
  localparam int HOLD_SPAN = INTERP_SPAN + EDGE_TAPS - 1;
  localparam int HOLD_W = $clog2(HOLD_SPAN + 1);

  // Tap k weights the sample k T/2 old. Even taps form the even sum, odd taps
  // the odd sum; together they are a 14-tap lowpass of about 0.04 cycle per
  // sample, shifted to the band edges at +-0.25 cycle per sample.
  localparam int EDGE_COEF[EDGE_TAPS] = '{1, 1, -3, -4, 5, 6, -7, -7, 6, 5, -4, -3, 1, 1};

  // Lock windows on the averaged output, in output units. One output gives
  // about 2.2e5 per cycle per T/2 sample of small offset at every order.
  localparam int LOCK_GOOD = 1760;  // 0.008 cycle per T/2 sample
  localparam int LOCK_BAD = 4400;  // 0.02 cycle per T/2 sample
  localparam int LOCK_FAR = 7500;  // about 0.04 cycle per T/2 sample, bad once the channel tracks
  localparam int FINE_ENTER = 440;  // 0.002 cycle per T/2 sample, fine gear from here

  // Frequency loop gain, KI_MANTISSA * 2^-KI_SHIFT on 1,024 times the summed
  // detector output
  typedef dh_pkg::gain_t loop_gain_t;

  localparam loop_gain_t GAIN_ACQ = '{4'd0, 5'd0, 4'd9, 5'd10};

  typedef struct packed {
    logic signed [SAMPLE_Q_W-1:0] re;
    logic signed [SAMPLE_Q_W-1:0] im;
  } sample_q_t;

  typedef struct packed {
    logic [PHASE_W-1:0]       phase;
    logic signed [FREQ_W-1:0] freq;
    sample_q_t [LINE_LEN-1:0] line;     // last outputs, line[0] the newest
    logic signed [AVG_W-1:0]  average;  // lock figure
    logic [SETTLE_W-1:0]      settle;   // outputs since the start, saturating
    logic                     fine;     // frequency lock seen, fine gain
    logic [HOLD_W-1:0]        hold;     // samples still held after a level step
  } derot_ctx_t;

  localparam int CTX_W = $bits(derot_ctx_t);
  localparam int CTX_WORD_W = 256;
  localparam string CTX_MACRO = "fakeram7_64x256";

  function automatic logic [ORDER_SHIFT_W-1:0] sample_shift(qam_e order);
    case (order)
      QAM16:   return 4'd6;
      QAM32:   return 4'd6;
      QAM64:   return 4'd7;
      QAM128:  return 4'd7;
      default: return 4'd8;
    endcase
  endfunction

  function automatic logic [ORDER_SHIFT_W-1:0] output_shift(qam_e order);
    case (order)
      QAM16:   return 4'd1;
      QAM32:   return 4'd0;
      QAM64:   return 4'd1;
      QAM128:  return 4'd0;
      default: return 4'd1;
    endcase
  endfunction

  // Reset value of CARRIER_GAIN_ACQ
  localparam dh_pkg::gain_t CARRIER_GAIN_ACQ_RESET = GAIN_ACQ;

endpackage
