// Formats, loop gains, lock windows and context layout of the derotator.
package dh_derot_pkg;

  import dh_pkg::*;

  localparam int PHASE_W = CFREQ_W;  // carrier phase, unsigned Q0.24 cycles
  localparam int FREQ_W = 32;  // loop frequency, signed Q0.32 cycles per T/2 sample
  localparam int INDEX_W = 10;  // table phase, 1,024 steps per cycle
  localparam int TRIG_W = 16;  // cosine and sine, signed Q1.15
  localparam int PROD_W = SAMPLE_W + TRIG_W;
  localparam int PERR_W = 16;
  localparam int ESUM_W = 20;  // mailbox sum, saturating
  localparam int ECOUNT_W = 5;  // mailbox count, saturating
  localparam int ORDER_SHIFT_W = 4;

  // FREQUENCY DETECTOR
  localparam int PREV_W = 8;  // previous output, rounded and saturated
  localparam int PREV_MAX = (1 << (PREV_W - 1)) - 1;
  localparam int FD_W = SAMPLE_W + PREV_W + 3;  // one pair, after the order shift
  localparam int FSUM_W = 32;  // sum over the pairs of one slot
  localparam int AVG_FRAC = 4;  // fraction bits of the lock average
  localparam int AVG_W = FD_W + AVG_FRAC;
  localparam int AVG_SHIFT = 11;  // lock average, 2^-11 per pair
  localparam int SETTLE_W = AVG_SHIFT + 2;  // pairs seen, up to 2^(AVG_SHIFT+1)

  // Lock windows on the averaged pair, in pair units. One pair gives about
  // 6.8e5 per cycle per T/2 sample of offset at every order.
  localparam int LOCK_GOOD = 5440;  // 0.008 cycle per T/2 sample
  localparam int LOCK_BAD = 13600;  // 0.02 cycle per T/2 sample

  // Loop gain, MANTISSA * 2^-SHIFT on 256 times the summed error
  typedef dh_pkg::gain_t loop_gain_t;

  // Phase loop on carrier_trk, frequency detector on carrier_acq (KI only)
  localparam loop_gain_t GAIN_ACQ = '{4'd0, 5'd0, 4'd9, 5'd11};
  localparam loop_gain_t GAIN_TRK = '{4'd7, 5'd8, 4'd13, 5'd8};

  typedef struct packed {
    logic signed [PREV_W-1:0] re;
    logic signed [PREV_W-1:0] im;
  } prev_t;

  typedef struct packed {
    logic [PHASE_W-1:0]       phase;
    logic signed [FREQ_W-1:0] freq;
    prev_t                    prev;       // last output of the channel
    logic                     have_prev;
    logic signed [AVG_W-1:0]  average;    // lock figure
    logic [SETTLE_W-1:0]      settle;     // pairs since the start, saturating
  } derot_ctx_t;

  localparam int CTX_W = $bits(derot_ctx_t);

  // Shifts that bring the slicer's phase error and the detector's pair to
  // one scale at every order: the mean constellation power is about 10, 20,
  // 42, 82 and 170 level units for 16- to 256-QAM.
  function automatic logic [ORDER_SHIFT_W-1:0] perr_shift(qam_e order);
    case (order)
      QAM16:   return 4'd4;
      QAM32:   return 4'd3;
      QAM64:   return 4'd2;
      QAM128:  return 4'd1;
      default: return 4'd0;
    endcase
  endfunction

  function automatic logic [ORDER_SHIFT_W-1:0] prev_shift(qam_e order);
    case (order)
      QAM16:   return 4'd6;
      QAM32:   return 4'd6;
      QAM64:   return 4'd7;
      QAM128:  return 4'd7;
      default: return 4'd8;
    endcase
  endfunction

  function automatic logic [ORDER_SHIFT_W-1:0] pair_shift(qam_e order);
    case (order)
      QAM16:   return 4'd2;
      QAM32:   return 4'd1;
      QAM64:   return 4'd1;
      QAM128:  return 4'd0;
      default: return 4'd0;
    endcase
  endfunction

  // Reset values of CARRIER_GAIN_ACQ and CARRIER_GAIN_TRK
  localparam dh_pkg::gain_t CARRIER_GAIN_ACQ_RESET = GAIN_ACQ;
  localparam dh_pkg::gain_t CARRIER_GAIN_TRK_RESET = GAIN_TRK;

endpackage
