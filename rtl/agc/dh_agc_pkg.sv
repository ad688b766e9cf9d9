// Formats and context layout of the digital AGC.
package dh_agc_pkg;

  import dh_pkg::*;

  localparam int GAIN_W = 24;  // log2 amplitude gain, signed Q4.20
  localparam int GAIN_FRAC = 20;
  localparam int MANT_SEL = 8;  // gain fraction bits that select the mantissa
  localparam int POST_W = 16;  // posted gain, signed Q4.12
  localparam int SHORT_W = 38;  // sum of |x|^2 over the short window
  localparam int SHORT_COUNT_W = 7;
  localparam int LONG_W = 44;  // sum of |x|^2 over the tracking window
  localparam int LONG_COUNT_W = 13;
  localparam int UPDATES_W = 16;  // tracking updates since the last jump, saturating
  localparam int SHORT_WINDOW = 64;  // samples per short window
  localparam int LONG_LEVELS = 6;  // tracking window grows from 64 to 64 x 2^6 samples
  localparam int LOG_W = 20;  // log2 values, signed, 10 fraction bits
  localparam int LOG_FRAC = 10;
  localparam int NORM_W = 9;  // bits below the leading one that enter the log
  localparam int LEAD_W = 6;
  localparam int MANT_W = 16;  // gain mantissa operand, 14 fraction bits
  localparam int PROD_W = SAMPLE_W + MANT_W;
  localparam int SETPOINT_LOG2_UNIT = 10;  // setpoint LSB is 2^10 of |y|^2
  localparam int FAST_ERROR = 2 << LOG_FRAC;  // 6 dB of power
  localparam int REACQUIRE_ERROR = 3 << (LOG_FRAC - 3);  // 1.13 dB of power
  localparam int SETTLE_ERROR = 1 << LOG_FRAC;  // 3 dB of power, lock window
  localparam int POWER_REG_W = 16;  // setpoint and loss-of-signal power fields
  localparam int FAST_W = 36;  // sum of |x|^2 over the step window
  localparam int FAST_COUNT_W = 5;
  localparam int FAST_WINDOW = 16;  // samples of a step-window test
  localparam int FAST_MIN = 8;  // samples after a detection before the step jump
  localparam int LOW_RUN = 16;  // low samples in a row that detect a step down
  localparam int RESTEP_ERROR = 2 << LOG_FRAC;  // 6 dB of power, a further step jump
  localparam int RAIL_LOG2_BASE = 7;  // out-of-window rail level 2^(7 + n), 4^n >= S
  localparam int LOW_W = 11;  // low rail level, 8 sqrt(S) to within 3 %
  localparam int LOW_ROOT_SHIFT = 2;
  localparam int LEVEL_W = 13;  // level average E, signed, L units
  localparam int LEVEL_ERROR = 1 << (LOG_FRAC - 1);  // 1.5 dB of power, a level change
  localparam int LEVEL_SHIFT_NEAR = 2;  // level average weight at 4 samples per symbol or fewer
  localparam int LEVEL_SHIFT_FAR = 3;
  localparam int RAMP_LIMIT = 43541;  // 0.25 dB of amplitude in units of G, ramp after a held jump
  localparam int FIRST_LIMIT = 87082;  // 0.5 dB, the ramp's first update after a pooled held jump
  localparam int AGE_W = 4;  // gear updates with |E| at LEVEL_AGE_ERROR or more, saturating
  localparam int LEVEL_AGE_ERROR = 3 << (LOG_FRAC - 5);  // 0.28 dB of power
  localparam int AGE_LIMIT = 12;  // a level change or reacquire past this age is late
  localparam int LATE_LIMIT = 87082;  // 0.5 dB of amplitude in units of G, a late move
  localparam int QUIET_W = 4;
  localparam int QUIET_UPDATES = 15;  // gear updates in IDLE before a setpoint move
  localparam int MOVE_SHIFT = 3;  // a setpoint move is one eighth of the applied setpoint
  localparam int COARSE_W = 7;  // output rail magnitude in units of 2^n, A = 2^(7 + n)
  localparam int COARSE_POWER_W = 2 * COARSE_W + 1;
  localparam int BASE_W = 11;  // setpoint power in coarse units, 257 .. 1,024
  localparam int RISE_W = 15;  // step-up sum U, below RISE_LIMIT_FAR x the base
  localparam int FALL_W = 14;  // step-down sum D, below FALL_LIMIT_FAR x the base
  localparam int RISE_DRIFT = 2;  // step-up drift in base powers, 3 dB above the setpoint
  localparam int RISE_LIMIT_NEAR = 12;  // step-up threshold in base powers, 2.67 samples per symbol or fewer
  localparam int RISE_LIMIT_MID = 24;
  localparam int RISE_LIMIT_FAR = 28;  // above 4 samples per symbol
  localparam int FALL_LIMIT_NEAR = 10;  // step-down threshold in base powers
  localparam int FALL_LIMIT_MID = 12;
  localparam int FALL_LIMIT_FAR = 16;
  localparam int FALL_SHIFT = 4;  // step-down drift is FALL_FRACTION / 2^FALL_SHIFT of the base
  localparam int FALL_FRACTION = 5;

  // Level-step state; every state but IDLE holds the channel's tokens
  typedef enum logic [1:0] {
    STEP_IDLE   = 2'd0,
    STEP_DETECT = 2'd1,  // step seen by a sample test, step jump pending
    STEP_SETTLE = 2'd2,  // step jump taken, waiting for the ramp's first update
    STEP_DROP   = 2'd3   // low run seen, step jump pending while the samples stay low
  } step_e;

  typedef struct packed {
    logic [LEAD_W-1:0] lead;
    logic [NORM_W-1:0] frac;
  } norm_t;

  typedef struct packed {
    logic signed [GAIN_W-1:0]  gain;
    logic [SHORT_W-1:0]        short_sum;
    logic [SHORT_COUNT_W-1:0]  short_count;
    logic [LONG_W-1:0]         long_sum;
    logic [LONG_COUNT_W-1:0]   long_count;
    logic [UPDATES_W-1:0]      updates;
    logic [FAST_W-1:0]         fast_sum;
    logic [FAST_COUNT_W-1:0]   fast_count;
    step_e                     step;
    logic [POWER_REG_W-1:0]    applied;      // applied setpoint Sa, zero until loaded
    logic signed [LEVEL_W-1:0] level;
    logic [QUIET_W-1:0]        quiet;
    logic                      limited;      // ramp updates limited after a held jump
    logic [RISE_W-1:0]         rise_sum;     // step-up sum U, zero outside IDLE
    logic [FALL_W-1:0]         fall_sum;     // step-down sum D, zero outside IDLE
    logic [AGE_W-1:0]          age;          // level age A
    logic                      pooled;       // the last held jump rested on a whole short window
  } agc_ctx_t;

  localparam int CTX_W = $bits(agc_ctx_t);
  localparam string CTX_MACRO = "fakeram7_64x256";  // one row of 256 bits per channel

  // Setpoint of each order when the AGC register's field is zero. It puts the
  // mean constellation power 2 (M - 1) / 3 at 512 LSBs per level.
  function automatic logic [POWER_REG_W-1:0] builtin_setpoint(qam_e order);
    case (order)
      QAM16:   return 16'd2560;
      QAM32:   return 16'd5120;
      QAM64:   return 16'd10752;
      QAM128:  return 16'd20992;
      default: return 16'd43520;
    endcase
  endfunction

  // Reset value of LOS_THRESH.POWER, in the setpoint's unit: an output power
  // of 2^21 LSBs squared, which at full gain is an input 63 dB below full scale
  localparam logic [15:0] LOS_POWER_RESET = 16'd2048;

  // Reset value of the AGC register's SHIFT field, the recommended loop shift
  localparam logic [3:0] AGC_SHIFT_RESET = 4'd6;

endpackage
