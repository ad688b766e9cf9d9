// Formats, loop gains and context layout of the derotator.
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

  // Loop gain, MANTISSA * 2^-SHIFT on 256 times the summed error
  typedef struct packed {
    logic [3:0] kp_mantissa;
    logic [4:0] kp_shift;
    logic [3:0] ki_mantissa;
    logic [4:0] ki_shift;
  } loop_gain_t;

  localparam loop_gain_t GAIN_ACQ = '{4'd7, 5'd8, 4'd13, 5'd8};
  localparam loop_gain_t GAIN_TRK = '{4'd7, 5'd10, 4'd13, 5'd12};

  typedef struct packed {
    logic [PHASE_W-1:0]       phase;
    logic signed [FREQ_W-1:0] freq;
  } derot_ctx_t;

  localparam int CTX_W = $bits(derot_ctx_t);

  // Reset values of CARRIER_GAIN_ACQ and CARRIER_GAIN_TRK
  localparam dh_pkg::gain_t CARRIER_GAIN_ACQ_RESET = dh_pkg::gain_t'(GAIN_ACQ);
  localparam dh_pkg::gain_t CARRIER_GAIN_TRK_RESET = dh_pkg::gain_t'(GAIN_TRK);

endpackage
