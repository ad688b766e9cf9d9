// Formats and context layout of the digital AGC.
package dh_agc_pkg;

  import dh_pkg::*;

  localparam int GAIN_W = 24;  // log2 amplitude gain, signed Q4.20
  localparam int GAIN_FRAC = 20;
  localparam int POST_W = 16;  // posted gain, signed Q4.12
  localparam int PSUM_W = 36;  // sum of |x|^2 over the window
  localparam int COUNT_W = 5;
  localparam int WINDOW = 16;  // samples per gain update
  localparam int LOG_W = 20;  // log2 values, signed, 10 fraction bits
  localparam int LOG_FRAC = 10;
  localparam int MANT_W = 16;  // gain mantissa operand, 14 fraction bits
  localparam int PROD_W = SAMPLE_W + MANT_W;
  localparam int SETPOINT_LOG2_UNIT = 10;  // setpoint LSB is 2^10 of |y|^2
  localparam int FAST_ERROR = 2 << LOG_FRAC;  // 6 dB of power

  typedef struct packed {
    logic signed [GAIN_W-1:0] gain;
    logic [PSUM_W-1:0]        psum;
    logic [COUNT_W-1:0]       count;
  } agc_ctx_t;

  localparam int CTX_W = $bits(agc_ctx_t);

endpackage
