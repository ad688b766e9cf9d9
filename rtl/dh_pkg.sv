// Shared types and constants of the demodulator datapath.
package dh_pkg;

  // SLOTS AND BEATS
  localparam int CHAN_W = 3;  // token field, wide enough for eight channels
  localparam int EPOCH_W = 4;
  localparam int BEAT_CYCLES = 3;
  localparam int SLOT_BEATS = 16;
  localparam int SLOT_CYCLES = BEAT_CYCLES * SLOT_BEATS;
  localparam int BEAT_W = $clog2(SLOT_BEATS);

  // INPUT FIFO
  localparam int FIFO_DEPTH = 64;
  localparam int FIFO_WATERMARK = 32;

  // SAMPLE FORMATS
  localparam int IN_W = 12;  // AXIS input I and Q
  localparam int SAMPLE_W = 16;  // every complex sample between stages
  localparam int SYM_BITS_W = 10;  // up to 1024-QAM
  localparam int SYM_NBITS_W = $clog2(SYM_BITS_W + 1);

  localparam int MAP_INDEX_W = 8;  // constellation table index, 256 first-quadrant points per channel
  localparam int MAP_ENTRY_W = 8;

  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [CHAN_W+MAP_INDEX_W-1:0] map_addr_t;  // channel, then table entry

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } cplx_t;

  // BEAT TOKEN
  // One token leaves the scheduler every BEAT_CYCLES cycles, with or without
  // a sample, and every stage passes it on at its own fixed latency.
  typedef struct packed {
    chan_t             chan;
    epoch_t            epoch;
    logic [BEAT_W-1:0] beat;   // 0 .. SLOT_BEATS-1 within the slot
    logic              first;  // beat 0
    logic              last;   // beat SLOT_BEATS-1
  } beat_hdr_t;

  typedef struct packed {
    beat_hdr_t hdr;
    logic      data_valid;
    logic      strobe;      // after the interpolator: on-time (symbol) T/2 sample
    logic      hold;        // AGC level step in progress: loops and detectors hold
    cplx_t     data;
  } tok_t;

  // CHANNEL MODE
  typedef enum logic [2:0] {
    QAM16   = 3'd0,
    QAM32   = 3'd1,
    QAM64   = 3'd2,
    QAM128  = 3'd3,
    QAM256  = 3'd4,
    QAM1024 = 3'd5
  } qam_e;

  typedef enum logic [1:0] {
    DECIM_1 = 2'd0,
    DECIM_2 = 2'd1,
    DECIM_4 = 2'd2
  } decim_e;

  localparam int RATIO_W = 24;  // NCO step, output intervals per input sample, unsigned Q0.24
  localparam int CFREQ_W = 24;  // carrier NCO, cycles per T/2 sample, signed Q0.24

  typedef struct packed {
    qam_e               order;
    decim_e             decim;
    logic [RATIO_W-1:0] ratio;
    logic               rolloff_loaded;  // 0: built-in 0.15 set
    logic               invert;          // spectral inversion
    logic               dfe;             // 0: linear equalizer
  } mode_t;

  // Bits per symbol of each order.
  function automatic logic [SYM_NBITS_W-1:0] qam_bits(qam_e order);
    case (order)
      QAM16:   return SYM_NBITS_W'(4);
      QAM32:   return SYM_NBITS_W'(5);
      QAM64:   return SYM_NBITS_W'(6);
      QAM128:  return SYM_NBITS_W'(7);
      QAM1024: return SYM_NBITS_W'(10);
      default: return SYM_NBITS_W'(8);
    endcase
  endfunction

  // Left shift that brings an error scaled by the order's mean power (about
  // 10, 20, 42, 82 and 170 level units) to the scale of 256-QAM
  localparam int POWER_SHIFT_W = 3;

  function automatic logic [POWER_SHIFT_W-1:0] order_power_shift(qam_e order);
    case (order)
      QAM16:   return 3'd4;
      QAM32:   return 3'd3;
      QAM64:   return 3'd2;
      QAM128:  return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  // LIVE SETTINGS
  typedef struct packed {
    logic [15:0]               agc_setpoint;   // target mean |x|^2 at the AGC output, see doc
    logic [3:0]                agc_shift;      // loop gain 2^-shift
    logic signed [CFREQ_W-1:0] carrier_freq;   // open-loop carrier NCO word
    logic [3:0]                fsync_hits;     // sync bytes in a row to lock
    logic [3:0]                fsync_misses;   // sync bytes missed in a row to unlock
    logic                      credit_enable;  // output waits for credit
  } live_t;

  // LOOP CONTROLS
  // Written by the sequencer, sampled by each stage at its slot boundary.
  typedef enum logic [1:0] {
    EQ_HOLD = 2'd0,  // taps frozen
    EQ_CMA  = 2'd1,
    EQ_LMS  = 2'd2
  } eq_mode_e;

  typedef struct packed {
    logic     timing_enable;
    logic     timing_track;    // tracking gains instead of acquisition gains
    logic     carrier_enable;
    logic     carrier_track;   // phase detector instead of frequency detector
    eq_mode_e eq_mode;
  } loopctl_t;

  // LOOP GAINS
  // Mantissa times a power of two, so no general multiplier is spent on a gain.
  // Laid out as the TIMING_GAIN and CARRIER_GAIN registers.
  typedef struct packed {
    logic [3:0] kp_mantissa;
    logic [4:0] kp_shift;
    logic [3:0] ki_mantissa;
    logic [4:0] ki_shift;
  } gain_t;

  // TUNING, LIVE PER CHANNEL
  // Register fields as written by software; each stage gives them their meaning.
  typedef struct packed {
    gain_t       timing_acq;
    gain_t       timing_trk;
    gain_t       carrier_acq;
    gain_t       carrier_trk;
    logic [4:0]  cma_step;       // EQ_STEP.CMA
    logic [4:0]  lms_step;       // EQ_STEP.LMS
    logic [15:0] eq_enter;       // EQ_THRESH.ENTER_LMS
    logic [15:0] eq_exit;        // EQ_THRESH.EXIT_LMS
    logic [15:0] los_power;      // LOS_THRESH.POWER
    logic [15:0] frame_timeout;  // LOS_THRESH.FRAME_TIMEOUT
    logic [4:0]  mer_log2;       // MER_WINDOW.LOG2_SYMBOLS
    gain_t       phase_wide;     // PHASE_GAIN_WIDE, fourth-power wide gear
    gain_t       phase_narrow;   // PHASE_GAIN_NARROW, fourth-power narrow gear
    logic [4:0]  offload_shift;  // PHASE_OFFLOAD.SHIFT, frequency offload time constant
    logic [15:0] los_margin;     // LOS_MARGIN, AGC gain rise over the gain at the last TS lock
    logic [7:0]  timing_limit;   // TIMING_LIMIT.BOUND, timing integrator limit
  } tune_t;

  // LOCK DETECTORS
  // A detector posts at most once per slot of its channel. Between the lock
  // and the unlock window neither flag is set, which gives the hysteresis.
  typedef struct packed {
    chan_t  chan;
    epoch_t epoch;
    logic   good;   // figure inside the lock window
    logic   bad;    // figure outside the unlock window
  } lock_post_t;

  // Lock state per channel, laid out as the LOCK register.
  typedef struct packed {
    logic ts;
    logic frame;
    logic eq_dd;
    logic carrier;
    logic timing;
    logic agc;
  } lock_t;

  localparam int SEQ_STATE_W = 3;  // acquisition sequencer state, read in LOCK

  typedef enum logic [1:0] {
    CAUSE_LOS           = 2'd0,  // power below LOS_THRESH at full gain
    CAUSE_ACQ_TIMEOUT   = 2'd1,  // an acquisition step ran past its time limit
    CAUSE_FRAME_TIMEOUT = 2'd2,  // frame lock lost for FRAME_TIMEOUT
    CAUSE_CARRIER       = 2'd3   // band-edge residual past its tracking limit
  } restart_cause_e;

  // EQUALIZER TO DEMAPPER
  // Decision levels are odd integers, -15 .. 15 on each axis.
  typedef struct packed {
    chan_t             chan;
    epoch_t            epoch;
    cplx_t             slicer_in;
    logic              hold;       // symbol of an AGC level step, left out of measurements
    logic signed [4:0] re;
    logic signed [4:0] im;
  } dec_t;

  // DEMAPPER TO FRAME SYNC
  typedef struct packed {
    chan_t                  chan;
    epoch_t                 epoch;
    logic [SYM_NBITS_W-1:0] nbits;  // bits per symbol
    logic [SYM_BITS_W-1:0]  bits;   // right aligned, bit nbits-1 is the first on the wire
  } sym_t;

  // BYTES BEHIND THE FRAME SYNC
  localparam int PKT_BYTES = 204;
  localparam int TS_BYTES = 188;
  localparam int GROUP_PKTS = 8;
  localparam int RING_SLOTS = 4;

  typedef struct packed {
    chan_t      chan;
    epoch_t     epoch;
    logic       sop;    // first byte of a packet (the sync byte)
    logic [2:0] group;  // packet index within the 8-packet group, valid with sop
    logic [7:0] data;
  } byte_t;

  typedef struct packed {
    chan_t      chan;
    epoch_t     epoch;
    logic [1:0] slot;   // ring slot in the packet store
    logic [2:0] group;
  } pkt_desc_t;

endpackage
