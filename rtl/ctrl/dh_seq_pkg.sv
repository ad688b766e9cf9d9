// States, time limits and counts of the acquisition sequencer.
package dh_seq_pkg;

  import dh_pkg::SEQ_STATE_W;
  import dh_pkg::RATIO_W;

  // STATES
  typedef enum logic [SEQ_STATE_W-1:0] {
    SEQ_IDLE  = 3'd0,
    SEQ_AGC   = 3'd1,
    SEQ_FREQ  = 3'd2,
    SEQ_PHASE = 3'd3,
    SEQ_FRAME = 3'd4,
    SEQ_TRACK = 3'd5
  } seq_state_e;

  // LOCK DETECTORS
  localparam int SEQ_DETECTORS = 4;
  localparam int SEQ_DET_AGC = 0;
  localparam int SEQ_DET_TIMING = 1;
  localparam int SEQ_DET_CARRIER = 2;
  localparam int SEQ_DET_EQ = 3;

  // Consecutive posts, saturating
  localparam int SEQ_RUN_W = 5;

  typedef struct packed {
    logic                 good;   // run of good posts, else of bad posts
    logic [SEQ_RUN_W-1:0] count;  // 0: no run
  } seq_run_t;

  // HYSTERESIS
  localparam logic [SEQ_RUN_W-1:0] SEQ_AGC_LOCK_POSTS = 5'd4;
  localparam logic [SEQ_RUN_W-1:0] SEQ_AGC_UNLOCK_POSTS = 5'd16;  // also loss of signal
  localparam logic [SEQ_RUN_W-1:0] SEQ_TIMING_LOCK_POSTS = 5'd8;
  localparam logic [SEQ_RUN_W-1:0] SEQ_TIMING_UNLOCK_POSTS = 5'd16;
  localparam logic [SEQ_RUN_W-1:0] SEQ_CARRIER_LOCK_POSTS = 5'd8;
  localparam logic [SEQ_RUN_W-1:0] SEQ_CARRIER_UNLOCK_POSTS = 5'd16;
  localparam logic [SEQ_RUN_W-1:0] SEQ_EQ_LOCK_POSTS = 5'd8;
  localparam logic [SEQ_RUN_W-1:0] SEQ_EQ_UNLOCK_POSTS = 5'd4;

  localparam logic [SEQ_DETECTORS-1:0][SEQ_RUN_W-1:0] SEQ_LOCK_POSTS = {
    SEQ_EQ_LOCK_POSTS, SEQ_CARRIER_LOCK_POSTS, SEQ_TIMING_LOCK_POSTS, SEQ_AGC_LOCK_POSTS
  };
  localparam logic [SEQ_DETECTORS-1:0][SEQ_RUN_W-1:0] SEQ_UNLOCK_POSTS = {
    SEQ_EQ_UNLOCK_POSTS, SEQ_CARRIER_UNLOCK_POSTS, SEQ_TIMING_UNLOCK_POSTS, SEQ_AGC_UNLOCK_POSTS
  };

  // STEP TIMER
  // Symbols in units of 2^-6. One frame adds RATIO / D / 2^15 of them.
  localparam int SEQ_TIMER_FRAC_W = 6;
  localparam int SEQ_TIMER_WHOLE_W = 17;
  localparam int SEQ_TIMER_W = SEQ_TIMER_FRAC_W + SEQ_TIMER_WHOLE_W;
  localparam int SEQ_RATIO_SHIFT = 15;
  localparam int SEQ_STEP_W = RATIO_W - SEQ_RATIO_SHIFT;

  typedef logic [SEQ_TIMER_WHOLE_W-1:0] seq_symbols_t;

  // Time limits of the acquisition steps, in symbols. AGC, FREQ and PHASE
  // count from the start, within the front end's 20,000 symbols. FRAME
  // allows 60 packets of 1,632 bits at the order's bits per symbol.
  localparam seq_symbols_t SEQ_AGC_LIMIT = 17'd1000;
  localparam seq_symbols_t SEQ_FREQ_LIMIT = 17'd16750;
  localparam seq_symbols_t SEQ_PHASE_LIMIT = 17'd20000;
  localparam int SEQ_FRAME_BITS = 60 * 1632;

  function automatic seq_symbols_t seq_frame_limit(dh_pkg::qam_e order);
    case (order)
      dh_pkg::QAM16:  return seq_symbols_t'(SEQ_FRAME_BITS / 4);
      dh_pkg::QAM32:  return seq_symbols_t'(SEQ_FRAME_BITS / 5);
      dh_pkg::QAM64:  return seq_symbols_t'(SEQ_FRAME_BITS / 6);
      dh_pkg::QAM128: return seq_symbols_t'(SEQ_FRAME_BITS / 7);
      default:        return seq_symbols_t'(SEQ_FRAME_BITS / 8);
    endcase
  endfunction

  // LOSS OF SIGNAL
  localparam int SEQ_GAIN_W = 16;  // AGC gain post, signed Q4.12 log2 of the amplitude gain
  localparam int SEQ_HELD_SHIFT = 6;  // held gain and margin compare in Q4.6
  localparam int SEQ_HELD_W = SEQ_GAIN_W - SEQ_HELD_SHIFT;
  localparam int SEQ_HELD_DIFF_W = SEQ_HELD_W + 1;
  localparam int SEQ_SLEW_FRAMES_LOG2 = 6;  // the held gain steps once in 64 frames

  // Reset value of LOS_THRESH.FRAME_TIMEOUT, in symbols
  localparam logic [15:0] FRAME_TIMEOUT_RESET = 16'd12288;
  localparam logic [15:0] LOS_MARGIN_RESET = 16'd17689;  // 26 dB in Q4.12 log2 of the amplitude gain

endpackage
