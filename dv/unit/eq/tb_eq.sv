// Unit testbench of the equalizer against the C model, with channels in alternating slots.
module tb_eq
  import dh_pkg::*;
  import dh_eq_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
);

  // SCHEDULE OF SETTINGS 1 TO 4
  localparam int FRAMES = 300;
  localparam int CMA_FRAME = 10;  // first frame in constant-modulus mode
  localparam int LMS_FRAME = 120;  // first frame in decision-directed mode
  localparam int FALLBACK_FRAME = 150;  // back to constant modulus, taps kept
  localparam int RETURN_FRAME = 165;  // decision-directed again
  localparam int RESTART0_FRAME = 180;
  localparam int RESTART1_FRAME = 230;  // with a change of mode
  localparam int RESET_FRAME = 60;  // block reset inside the slot of channel 1
  localparam int QUIET_FRAMES = 5;  // setting 4, small noise from LMS_FRAME on

  // SCHEDULE OF THE CARRIER SETTINGS
  // The testbench sequences these channels as the acquisition sequencer does,
  // on the model's lock posts.
  localparam int LOOP_FRAMES = 1600;
  localparam int PHASE_FRAMES = 40;  // frames of FREQ after AGC, counted from the channel's start
  localparam int DD_LOCK_POSTS = 8;  // good posts in a row that set EQ_DD
  localparam int DD_UNLOCK_POSTS = 4;  // bad posts in a row that clear it
  localparam int DROP_FRAME = 700;  // EQ_DD cleared by the testbench, as a frame-lock fall
  localparam int STEP_FRAME = 1000;  // carrier phase step
  localparam int JUMP_FRAME = 850;  // carrier frequency step
  localparam int FALLBACK_FORCED = 1100;  // setting 8: constant modulus from LMS until the restarts
  localparam int LOOP_RESTART0_FRAME = 1400;
  localparam int LOOP_RESTART1_FRAME = 1460;

  // Reset gains of the phase loop as the note gives them
  localparam gain_t NOTE_WIDE = '{
      kp_mantissa: 4'd6,
      kp_shift: 5'd7,
      ki_mantissa: 4'd7,
      ki_shift: 5'd13
  };
  localparam gain_t NOTE_NARROW = '{
      kp_mantissa: 4'd8,
      kp_shift: 5'd10,
      ki_mantissa: 4'd12,
      ki_shift: 5'd19
  };
  localparam gain_t NOTE_TRK = '{
      kp_mantissa: 4'd13,
      kp_shift: 5'd13,
      ki_mantissa: 4'd11,
      ki_shift: 5'd20
  };
  localparam logic [4:0] NOTE_OFFLOAD = 5'd10;

  localparam int WATCHDOG_CYCLES = 2000;
  localparam int MAX_ERRORS = 20;

  // MODEL
  import "DPI-C" function void eqm_reset(input int ch);
  import "DPI-C" function void eqm_slot(
    input int ch,
    input int order,
    input int dfe,
    input int eq_mode,
    input int cma_step,
    input int lms_step,
    input int carrier_enable,
    input int carrier_track,
    input int phase_wide,
    input int phase_narrow,
    input int carrier_trk,
    input int offload_shift
  );
  import "DPI-C" function int eqm_sample(
    input  int ch,
    input  int data_valid,
    input  int re,
    input  int im,
    input  int strobe,
    input  int hold,
    input  int cut,
    output int s_re,
    output int s_im,
    output int d_re,
    output int d_im,
    output int d_hold,
    output int foff_valid,
    output int foff
  );
  import "DPI-C" function int eqm_stat(input int which);
  import "DPI-C" function int eqm_tap(
    input int ch,
    input int k,
    input int part
  );
  import "DPI-C" function int eqm_feedback(
    input int ch,
    input int k,
    input int part
  );
  import "DPI-C" function int eqm_err_ff(
    input int ch,
    input int i,
    input int part
  );
  import "DPI-C" function int eqm_index(
    input int ch,
    input int i
  );
  import "DPI-C" function int eqm_line(
    input int ch,
    input int i,
    input int part
  );
  import "DPI-C" function int eqm_dec(
    input int ch,
    input int i,
    input int part
  );
  import "DPI-C" function int eqm_err(
    input int ch,
    input int i,
    input int part
  );
  import "DPI-C" function int eqm_count(input int ch);
  import "DPI-C" function int eqm_err_mode(
    input int ch,
    input int i
  );
  import "DPI-C" function int eqm_avg(input int ch);
  import "DPI-C" function int eqm_gain(
    input int ch,
    input int i
  );
  import "DPI-C" function int eqm_gain_track(input int ch);
  import "DPI-C" function int eqm_lms_age(input int ch);
  import "DPI-C" function int eqm_handed(input int ch);
  import "DPI-C" function int eqm_level_avg(input int ch);
  import "DPI-C" function int eqm_noise_avg(input int ch);
  import "DPI-C" function int eqm_spread_avg(input int ch);
  import "DPI-C" function int eqm_spread_last(input int ch);
  import "DPI-C" function int eqm_turn_avg(input int ch);
  import "DPI-C" function int eqm_loop_mean(input int ch);
  import "DPI-C" function int eqm_revert(input int ch);
  import "DPI-C" function int eqm_self_moved(input int ch);
  import "DPI-C" function int eqm_outer_avg(input int ch);
  import "DPI-C" function int eqm_self_up(input int ch);
  import "DPI-C" function longint eqm_triggers(input int ch);
  import "DPI-C" function int eqm_lock(
    input int ch,
    input int enter,
    input int exit_threshold
  );
  import "DPI-C" function int eqm_loop(
    input int ch,
    input int field
  );

  // CARRIER AND DEROTATOR
  import "DPI-C" function void eqs_start(
    input int  ch,
    input real offset
  );
  import "DPI-C" function void eqs_restart(input int ch);
  import "DPI-C" function void eqs_offset(
    input int  ch,
    input real offset
  );
  import "DPI-C" function void eqs_step(
    input int  ch,
    input real cycles
  );
  import "DPI-C" function void eqs_rotate(
    input  int ch,
    input  int re,
    input  int im,
    output int out_re,
    output int out_im
  );
  import "DPI-C" function void eqs_post(
    input int ch,
    input int foff
  );
  import "DPI-C" function void eqs_slot(
    input int ch,
    input int apply
  );
  import "DPI-C" function real eqs_residual(input int ch);

  // DUT
  logic                           clk = 1'b0;
  logic                           rst_n;
  logic        [NUM_CHANNELS-1:0] restart;
  mode_t       [NUM_CHANNELS-1:0] mode;
  loopctl_t    [NUM_CHANNELS-1:0] loopctl;
  logic                           tok_valid;
  tok_t                           tok;
  logic                           dec_valid;
  dec_t                           dec;
  logic                           foff_valid;
  chan_t                          foff_chan;
  epoch_t                         foff_epoch;
  logic signed [            23:0] foff;
  tune_t       [NUM_CHANNELS-1:0] tune;
  tune_t       [NUM_CHANNELS-1:0] tune_plan;  // as programmed, without the scrambling
  logic                           lock_valid;
  lock_post_t                     lock_carrier;
  lock_post_t                     lock;

  always #1 clk = ~clk;

  dh_eq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_restart     (restart),
      .i_mode        (mode),
      .i_loopctl     (loopctl),
      .i_tok_valid   (tok_valid),
      .i_tok         (tok),
      .o_dec_valid   (dec_valid),
      .o_dec         (dec),
      .o_foff_valid  (foff_valid),
      .o_foff_chan   (foff_chan),
      .o_foff_epoch  (foff_epoch),
      .o_foff        (foff),
      .i_tune        (tune),
      .o_lock_valid  (lock_valid),
      .o_lock        (lock),
      .o_lock_carrier(lock_carrier)
  );

  // EXPECTED RESULTS
  typedef struct {
    int epoch;
    int s_re;
    int s_im;
    int d_re;
    int d_im;
    int hold;
    int posted;  // the symbol made an offload post
    bit cancelled;  // left after a restart that cancelled it: values not specified
  } expect_t;

  typedef struct {
    int epoch;
    int value;
  } foff_expect_t;

  expect_t      dec_queue          [NUM_CHANNELS]                                              [$];
  foff_expect_t foff_queue         [NUM_CHANNELS]                                              [$];
  int           errors = 0;
  int           decisions = 0;
  int           foff_posts = 0;
  int           ctx_checks = 0;
  int           cycle = 0;
  int           last_dec_cycle = 0;
  int           frames;

  // CHANNEL SETTINGS
  qam_e         order              [NUM_CHANNELS];
  logic         dfe                [NUM_CHANNELS];
  int           epoch              [NUM_CHANNELS];
  logic         next_on            [NUM_CHANNELS];
  logic         seen               [NUM_CHANNELS];
  logic         reset_due          [NUM_CHANNELS];
  loopctl_t     planned            [NUM_CHANNELS];  // loop controls of the channel's next slot
  real          offset             [NUM_CHANNELS];  // cycles per T/2 sample
  real          phase_step         [NUM_CHANNELS];  // cycles, at STEP_FRAME
  real          offset_after       [NUM_CHANNELS];  // cycles per T/2 sample, from JUMP_FRAME
  qam_e         order_after;
  logic         dfe_after;
  int           restart0_frame;
  int           restart1_frame;

  // BENCH SEQUENCER OF THE CARRIER SETTINGS
  int           start_frame        [NUM_CHANNELS];
  logic         eq_dd              [NUM_CHANNELS];
  int           good_run           [NUM_CHANNELS];
  int           bad_run            [NUM_CHANNELS];
  int           last_gear          [NUM_CHANNELS];
  int           dd_rises = 0;
  int           dd_falls = 0;

  // LEVEL-STEP HOLD
  // Setting 7 flags a span of beats on each channel and multiplies its
  // samples by LEVEL_STEP, as a step that the AGC has not yet followed.
  localparam int HOLD_BEATS = 40;
  localparam int LEVEL_STEP = 10;
  // From UNFLAGGED_FRAME on, the samples of its channels are 9/8 (1 dB)
  // larger without a flag, so the level detector holds them itself, and the
  // flagged span of the third hold frame falls in the tracking period after
  // that self-restore.
  localparam int UNFLAGGED_FRAME = 1180;
  int hold_frame              [           3];
  int hold_left               [NUM_CHANNELS];
  int held_tokens = 0;

  // SYMBOL SOURCE
  int sym_prev_re             [NUM_CHANNELS];
  int sym_prev_im             [NUM_CHANNELS];
  int sym_cur_re              [NUM_CHANNELS];
  int sym_cur_im              [NUM_CHANNELS];
  int sym_next_re             [NUM_CHANNELS];
  int sym_next_im             [NUM_CHANNELS];

  // COVERAGE COUNTS
  int slots_7 = 0;
  int slots_8 = 0;
  int collisions = 0;
  int block_resets = 0;
  int saturated_inputs = 0;
  int saturated_taps = 0;
  int cfg;
  int last_beat_symbols = 0;
  int posts_good = 0;
  int posts_bad = 0;
  int posts_between = 0;
  int held_decisions = 0;
  int cancelled_decisions = 0;
  int never_started = 0;
  int saturated_freqs = 0;
  int saturated_posts = 0;

  // Events counted by the model
  localparam int STAT_SKIPPED = 0;  // updates skipped after a mode switch
  localparam int STAT_FB_CLEARS = 1;  // feedback taps cleared in constant modulus
  localparam int STAT_OVERLOADS = 2;  // overloaded symbols dropped from the update
  localparam int STAT_WIDE = 3;  // phase-loop updates in the wide gear
  localparam int STAT_NARROW = 4;  // in the narrow gear
  localparam int STAT_DD = 5;  // decision directed
  localparam int STAT_TO_NARROW = 6;  // switches from the wide to the narrow gear
  localparam int STAT_TO_WIDE = 7;  // switches back
  localparam int STAT_HELD = 8;  // symbols inside a hold span
  localparam int STAT_POSTS = 9;  // offload posts
  localparam int STAT_HELD_SLOTS = 10;  // slots whose symbols all fell in a hold span
  localparam int STAT_AXIS_TURNS = 11;  // rotations by 90, 180 or 270 degrees
  localparam int STAT_WIDE_BAD = 12;  // bad posts of LMS slots in the wide gear alone
  localparam int STAT_SWAPPED_BAD = 13;  // bad posts below eq_enter and above eq_exit
  localparam int STAT_RESTORE = 14;  // symbols of an amplitude restore
  localparam int STAT_GAIN_OFF = 15;  // symbols that left a slicer gain other than one
  localparam int STAT_RING = 16;  // loop updates with the ring-weighted detector
  localparam int STAT_FROZEN = 17;  // loop updates with f held after a fallback
  localparam int STAT_SPELL = 18;  // constant-modulus symbols that keep the hand-over
  localparam int STAT_SPELL_FIGURE = 19;  // hand-overs given up there on the figure
  localparam int STAT_SPELL_END = 20;  // and at the end of the count
  localparam int STAT_FB_KEPT = 21;  // constant-modulus symbols with kept feedback taps

  // Phase-loop state of the model, for eqm_loop
  localparam int LOOP_PHASE = 0;
  localparam int LOOP_FREQ = 1;
  localparam int LOOP_GEAR = 2;
  localparam int LOOP_FIGURE = 3;
  localparam int LOOP_HOLD = 4;  // hold count
  localparam int LOOP_HELD = 5;  // held flag of the slot
  localparam int LOOP_SLOT_HELD = 6;  // the slot and the four symbols before it were held
  localparam int LOOP_QUAD_RE = 7;  // fourth power of the last symbol, 8 bits
  localparam int LOOP_QUAD_IM = 8;
  localparam int LOOP_RING_MEAN0 = 9;  // mean |q|^2 of the even symbols
  localparam int LOOP_RING_MEAN1 = 10;
  localparam int LOOP_RING_REF = 11;
  localparam int LOOP_RING_COUNT = 12;
  localparam int LOOP_SETTLED = 13;
  localparam int LOOP_FROZEN = 14;
  localparam int LOOP_LMS_LAST = 15;
  localparam int LOOP_ADVANCE = 16;  // phase advance averaged in the wide gear, A of the switch in the trial
  localparam int LOOP_SETTLE = 17;  // loop symbols with carrier_track
  localparam int LOOP_FED = 18;  // moves of f other than the offload in held symbols, not compared
  localparam int SETTLE_FULL = 511;  // the count at its end, past the narrow gear's trial

  // CONTEXT LAYOUT
  // Field offsets of the retired context from the least significant bit up,
  // as the equalizer note lists them from the most significant bit down.
  localparam int LINE_AT = 0;
  localparam int FF_AT = LINE_AT + LINE_LEN * 32;
  localparam int FB_AT = FF_AT + NUM_TAPS * 40;
  localparam int DEC_AT = FB_AT + 8 * 40;
  localparam int ERR_FF_AT = DEC_AT + DEC_RING * 10;
  localparam int ERR_ROT_AT = ERR_FF_AT + LMS_DELAY * 32;
  localparam int COUNT_AT = ERR_ROT_AT + LMS_DELAY * 32;
  localparam int TAG_AT = COUNT_AT + 4;
  localparam int INDEX_AT = TAG_AT + LMS_DELAY * 2;
  localparam int THETA_AT = INDEX_AT + 4 * 10;
  localparam int FREQ_AT = THETA_AT + 32;
  localparam int ADVANCE_AT = FREQ_AT + 29;
  localparam int SETTLE_AT = ADVANCE_AT + 30;
  localparam int GEAR_AT = SETTLE_AT + 9;
  localparam int FIGURE_AT = GEAR_AT + 1;
  localparam int QUAD_AT = FIGURE_AT + 32;
  localparam int LMS_LAST_AT = QUAD_AT + 16;
  localparam int FROZEN_AT = LMS_LAST_AT + 1;
  localparam int SETTLED_AT = FROZEN_AT + 1;
  localparam int RING_COUNT_AT = SETTLED_AT + 1;
  localparam int RING_REF_AT = RING_COUNT_AT + 10;
  localparam int RING_MEAN_AT = RING_REF_AT + 15;
  localparam int HOLD_AT = RING_MEAN_AT + 2 * 25;
  localparam int HELD_AT = HOLD_AT + 8;
  localparam int AVG_AT = HELD_AT + 1;
  localparam int NOISE_AT = AVG_AT + 28;
  localparam int OUTER_AT = NOISE_AT + 21;
  localparam int LEVEL_AT = OUTER_AT + 16;
  localparam int TRIGGER_AT = LEVEL_AT + 16;
  localparam int UP_AT = TRIGGER_AT + 8;
  localparam int SELF_AT = UP_AT + 1;
  localparam int MOVED_AT = SELF_AT + 5;
  localparam int REVERT_AT = MOVED_AT + 1;
  localparam int KEPT_AT = REVERT_AT + 1;
  localparam int GAIN_AT = KEPT_AT + 15;
  localparam int TRACK_AT = GAIN_AT + 4 * 20;
  localparam int LMS_AGE_AT = TRACK_AT + 9;
  localparam int HANDED_AT = LMS_AGE_AT + 10;
  localparam int SPREAD_LAST_AT = HANDED_AT + 1;
  localparam int SPREAD_AT = SPREAD_LAST_AT + 12;
  localparam int TURN_AT = SPREAD_AT + 19;
  localparam int LOOP_MEAN_AT = TURN_AT + 18;
  localparam int NOTE_CTX_W = LOOP_MEAN_AT + 28;

  typedef logic [NOTE_CTX_W-1:0] ctx_bits_t;

  // EXPECTED LOCK POSTS
  // Taken from the model when the drain window of the channel's slot closes.
  typedef struct {
    logic check;
    int   epoch;
    int   flags;
    int   carrier;  // 1 good, 2 bad, 0 neither
  } post_t;
  post_t post_expect[NUM_CHANNELS];

  // Retired context of the channel's previous slot, for the hold checks
  ctx_bits_t last_ctx[NUM_CHANNELS];
  logic last_valid[NUM_CHANNELS];
  int post_sum[NUM_CHANNELS];  // offload posts seen since
  logic slot_held_seen[NUM_CHANNELS];  // a held decision since the last post
  int held_slot_checks = 0;
  longint level_triggers = 0;  // of the model, over every epoch
  int neutral_checks = 0;

  function automatic logic loop_setting();
    return cfg >= 5;
  endfunction

  // Setting 2 starts on the unused mode code, which acts as EQ_HOLD.
  function automatic eq_mode_e mode_of_frame(int frame);
    if (frame < CMA_FRAME) return (cfg == 2) ? eq_mode_e'(2'd3) : EQ_HOLD;
    if (frame < LMS_FRAME) return EQ_CMA;
    if (frame >= FALLBACK_FRAME && frame < RETURN_FRAME) return EQ_CMA;
    return EQ_LMS;
  endfunction

  // Loop controls of a channel's slot in a frame. Settings 1 to 4 keep the
  // fixed mode schedule, with the carrier loop closed on some channels.
  function automatic loopctl_t loopctl_of(int ch, int frame);
    loopctl_t l;
    int age;
    l = '0;
    if (!loop_setting()) begin
      l.eq_mode = mode_of_frame(frame);
      // The loop runs on one of the two channels, so that the other's posts
      // still reach good in LMS on this schedule, which ignores the loop's
      // lock. Setting 4 runs it on both.
      case (cfg)
        3: begin
          l.carrier_enable = (ch % 3 == 0);
          l.carrier_track  = (ch % 2 == 0);
        end
        4: begin
          l.carrier_enable = (ch % 3 != 2);
          l.carrier_track  = (ch % 2 == 0);
        end
        default: begin
          l.carrier_enable = (ch % 3 == 1);
          l.carrier_track  = (ch % 2 == 1);
        end
      endcase
      // In setting 2 the loop channel posts bad in LMS while its gear is
      // wide, and then runs LMS without the loop, whose posts can be good.
      if (cfg == 2 && frame >= RETURN_FRAME) l.carrier_enable = 1'b0;
      return l;
    end
    age = frame - start_frame[ch];
    if (age < CMA_FRAME) return l;
    l.timing_enable  = 1'b1;
    l.carrier_enable = 1'b1;
    l.eq_mode        = EQ_CMA;
    if (age < CMA_FRAME + PHASE_FRAMES) return l;
    l.timing_track  = 1'b1;
    l.carrier_track = 1'b1;
    if (eq_dd[ch]) l.eq_mode = EQ_LMS;
    if (cfg == 8 && frame >= FALLBACK_FORCED && frame < FALLBACK_FORCED + 300) l.eq_mode = EQ_CMA;
    return l;
  endfunction

  function automatic int limit_of(qam_e o);
    case (o)
      QAM16:   return 3;
      QAM32:   return 5;
      QAM64:   return 7;
      QAM128:  return 11;
      default: return 15;
    endcase
  endfunction

  task automatic draw_symbol(input int ch, output int re, output int im);
    int lim;
    int corner;
    lim = limit_of(order[ch]);
    corner = (order[ch] == QAM32) ? 3 : (order[ch] == QAM128) ? 7 : lim;
    do begin
      re = 2 * $urandom_range(lim) - lim;
      im = 2 * $urandom_range(lim) - lim;
    end while ((re > corner || re < -corner) && (im > corner || im < -corner));
  endtask

  function automatic int noise();
    return $urandom_range(64) - 32;
  endfunction

  localparam int EDGES[8] = '{16384, -16384, 16383, -16383, 16385, -16385, 32767, -32768};

  function automatic int clamp16(int v);
    return v > 32767 ? 32767 : (v < -32768 ? -32768 : v);
  endfunction

  // Samples at two per symbol through a short echo, 512 LSBs per level,
  // then through the carrier and the derotator.
  task automatic make_sample(input int ch, input logic on_time, input logic step,
                             output cplx_t sample);
    int re;
    int im;
    int out_re;
    int out_im;
    // Setting 4 drives every saturation with full-scale noise, after the
    // edges of the exact rotation on the fresh path of its first frames.
    // Its first LMS frames take noise of 10 bits instead, which keeps most
    // slicer inputs inside the overload radius, so the phase loop's full
    // gains throw f onto its clamp and the offload post saturates. Those
    // symbols come before the phase detector's hand-over, where the level
    // detector does not run, so no self-hold can stop them. At full scale
    // almost every symbol is an overload, and a fresh channel that goes
    // straight to LMS after its restart self-holds nearly all of them.
    if (cfg == 4) begin
      sample.re = 16'($urandom);
      sample.im = 16'($urandom);
      if (frame >= LMS_FRAME && frame < LMS_FRAME + QUIET_FRAMES) begin
        sample.re = 16'($signed(sample.re[9:0]));
        sample.im = 16'($signed(sample.im[9:0]));
      end
      if (on_time && frame < CMA_FRAME) begin
        sample.re = 16'(EDGES[$urandom_range(7)]);
        sample.im = 16'(EDGES[$urandom_range(7)]);
      end
      return;
    end
    if (on_time) begin
      sym_prev_re[ch] = sym_cur_re[ch];
      sym_prev_im[ch] = sym_cur_im[ch];
      sym_cur_re[ch]  = sym_next_re[ch];
      sym_cur_im[ch]  = sym_next_im[ch];
      draw_symbol(ch, sym_next_re[ch], sym_next_im[ch]);
      re = 512 * sym_cur_re[ch] + 77 * sym_prev_re[ch] - 30 * sym_prev_im[ch] + noise();
      im = 512 * sym_cur_im[ch] + 77 * sym_prev_im[ch] + 30 * sym_prev_re[ch] + noise();
    end else begin
      re = 300 * (sym_cur_re[ch] + sym_next_re[ch]) - 40 * sym_prev_re[ch] + noise();
      im = 300 * (sym_cur_im[ch] + sym_next_im[ch]) - 40 * sym_prev_im[ch] + noise();
    end
    eqs_rotate(ch, re, im, out_re, out_im);
    if (cfg == 7 && ch < 2 && frame >= UNFLAGGED_FRAME) begin
      out_re = clamp16(out_re * 9 / 8);
      out_im = clamp16(out_im * 9 / 8);
    end
    if (step) begin
      out_re = clamp16(out_re * LEVEL_STEP);
      out_im = clamp16(out_im * LEVEL_STEP);
    end
    sample.re = 16'(out_re);
    sample.im = 16'(out_im);
  endtask

  // The fields that the stage samples at its swap, scrambled inside the
  // channel's own slot. The thresholds are sampled just before the lock
  // post, which falls in the next slot, so they keep their values.
  task automatic scramble_tune(input int ch);
    tune[ch].cma_step <= 5'($urandom);
    tune[ch].lms_step <= 5'($urandom);
    tune[ch].phase_wide <= gain_t'($urandom);
    tune[ch].phase_narrow <= gain_t'($urandom);
    tune[ch].carrier_trk <= gain_t'($urandom);
    tune[ch].offload_shift <= 5'($urandom);
  endtask

  // SLOT PLAN
  // Flipping beat 7 between sample and skip moves every later on-time sample by one beat.
  task automatic plan_slot(input int ch, input logic want_last_on, input logic want_end_on,
                           output logic [15:0] valid, output logic [15:0] strobe);
    logic on;
    int   skips;
    int   symbols;
    valid = '1;
    skips = $urandom_range(3);
    if (skips == 3) skips = 0;
    for (int s = 0; s < skips; s++) valid[$urandom_range(15)] = 1'b0;
    if (want_last_on) valid[15] = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      on = next_on[ch];
      for (int b = 0; b < 16; b++) begin
        strobe[b] = valid[b] && on;
        if (valid[b]) on = !on;
      end
      if ((want_last_on && !strobe[15]) || (want_end_on && !on)) valid[7] = !valid[7];
      else break;
    end
    next_on[ch] = on;
    symbols = $countones(strobe);
    if (symbols == 7) slots_7++;
    if (symbols == 8) slots_8++;
    if (strobe[15]) last_beat_symbols++;
  endtask

  // STIMULUS
  localparam int RESTART_FROM_BEAT = 8;
  localparam int EQM_NO_RESTART = 1000;  // as in the model
  localparam int DECISION_AFTER_S = 15;  // a decision leaves at S + 15
  logic restart_here;
  // A token's sample enters the line two cycles after its token. Channel 0
  // is restarted in that cycle, so the token's symbol never starts, and
  // channel 1 one cycle earlier, so the symbol is not cancelled. The
  // plusargs restart_delay0 and restart_delay1 move them.
  localparam int SAMPLE_ENTRY = 2;
  int restart_delay[2];  // cycles from the on-time token to the restart
  int restart_beat;  // the first on-time beat from RESTART_FROM_BEAT on
  int late_samples = 0;  // on-time samples entering after a restart
  int frame;
  logic [15:0] plan_valid;
  logic [15:0] plan_strobe;

  initial begin
    if ($bits(dut.u_ctx.o_retired) != NOTE_CTX_W)
      $fatal(1, "context is %0d bits, the note lists %0d", $bits(dut.u_ctx.o_retired), NOTE_CTX_W);
    if (!$value$plusargs("cfg=%d", cfg)) cfg = 1;
    if (!$value$plusargs("restart_delay0=%d", restart_delay[0])) restart_delay[0] = SAMPLE_ENTRY;
    if (!$value$plusargs("restart_delay1=%d", restart_delay[1]))
      restart_delay[1] = SAMPLE_ENTRY - 1;
    frames = loop_setting() ? LOOP_FRAMES : FRAMES;
    restart0_frame = loop_setting() ? LOOP_RESTART0_FRAME : RESTART0_FRAME;
    restart1_frame = loop_setting() ? LOOP_RESTART1_FRAME : RESTART1_FRAME;
    // channels past the first two cycle through the orders
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      order[c] = qam_e'(c % 5);
      dfe[c] = c[0];
      offset[c] = 0.0;
      phase_step[c] = 0.0;
      offset_after[c] = 0.0;
    end
    case (cfg)
      2: begin
        order[0] = QAM256;
        dfe[0] = 1'b1;
        order[1] = QAM32;
        dfe[1] = 1'b0;
        order_after = QAM128;
        dfe_after = 1'b1;
      end
      3: begin
        order[0] = QAM128;
        dfe[0] = 1'b0;
        order[1] = QAM16;
        dfe[1] = 1'b1;
        order_after = QAM256;
        dfe_after = 1'b0;
      end
      // Carrier offsets of about 0.4% of the symbol rate, as the frequency
      // loop leaves them, and a phase step once the channel tracks.
      5: begin
        order[0] = QAM16;
        dfe[0] = 1'b0;
        order[1] = QAM16;
        dfe[1] = 1'b1;
        order_after = QAM16;
        dfe_after = 1'b0;
        offset[0] = 0.002;
        offset[1] = -0.0015;
        phase_step[0] = 0.05;
        phase_step[1] = -0.04;
        // a frequency step on channel 1 that the decision-directed gear
        // cannot follow, so the loop falls back and turns wide again
        offset_after[0] = 0.002;
        offset_after[1] = 0.0025;
      end
      6: begin
        order[0] = QAM256;
        dfe[0] = 1'b1;
        order[1] = QAM256;
        dfe[1] = 1'b0;
        order_after = QAM256;
        dfe_after = 1'b1;
        offset[0] = 0.002;
        offset[1] = -0.0015;
        phase_step[0] = 0.02;
        phase_step[1] = -0.02;
        offset_after[0] = 0.002;
        offset_after[1] = -0.0015;
      end
      // The cross orders through every gear with the ring-weighted detector,
      // and a forced fallback from LMS (FALLBACK_FORCED) with a frequency
      // step inside it that the narrow gear cannot follow, so the loop turns
      // wide with f held.
      8: begin
        order[0] = QAM32;
        dfe[0] = 1'b0;
        order[1] = QAM128;
        dfe[1] = 1'b1;
        order_after = QAM128;
        dfe_after = 1'b0;
        offset[0] = 0.002;
        offset[1] = -0.0015;
        phase_step[0] = 0.03;
        phase_step[1] = -0.02;
        offset_after[0] = 0.006;
        offset_after[1] = -0.0055;
      end
      7: begin
        order[0] = QAM16;
        dfe[0] = 1'b0;
        order[1] = QAM256;
        dfe[1] = 1'b1;
        order_after = QAM256;
        dfe_after = 1'b0;
        offset[0] = 0.001;
        offset[1] = -0.0005;
        offset_after[0] = 0.001;
        offset_after[1] = -0.0005;
      end
      default: begin
        order[0] = QAM16;
        dfe[0] = 1'b0;
        order[1] = QAM64;
        dfe[1] = 1'b1;
        order_after = QAM32;
        dfe_after = 1'b0;
      end
    endcase

    // hold spans: one in the fourth-power gears, two once decision directed
    hold_frame = '{300, 900, 1200};

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      level_triggers += eqm_triggers(c);
      eqm_reset(c);
      eqs_start(c, offset[c]);
      epoch[c] = c;
      next_on[c] = 1'b1;
      seen[c] = 1'b0;
      reset_due[c] = 1'b0;
      start_frame[c] = 0;
      eq_dd[c] = 1'b0;
      good_run[c] = 0;
      bad_run[c] = 0;
      last_gear[c] = 0;
      hold_left[c] = 0;
      last_valid[c] = 1'b0;
      post_sum[c] = 0;
      slot_held_seen[c] = 1'b0;
      sym_prev_re[c] = 0;
      sym_prev_im[c] = 0;
      sym_cur_re[c] = 0;
      sym_cur_im[c] = 0;
      draw_symbol(c, sym_next_re[c], sym_next_im[c]);
      mode[c] = '0;
      mode[c].order = order[c];
      mode[c].dfe = dfe[c];
      planned[c] = loopctl_of(c, 0);
      loopctl[c] = planned[c];
      tune[c] = '0;
      tune[c].eq_enter = EQ_ENTER_RESET;
      tune[c].eq_exit = EQ_EXIT_RESET;
      tune[c].carrier_trk = NOTE_TRK;
      tune[c].phase_wide = NOTE_WIDE;
      tune[c].phase_narrow = NOTE_NARROW;
      tune[c].offload_shift = NOTE_OFFLOAD;
      post_expect[c].check = 1'b0;
    end

    // programmed steps and thresholds on channel 0, built-in steps elsewhere
    case (cfg)
      2: begin
        tune[0].cma_step = 5'd19;
        tune[0].lms_step = 5'd17;
        // +swap_thresh puts eq_enter above eq_exit
        tune[1].eq_enter = $test$plusargs("swap_thresh") ? 16'd50000 : 16'd30000;
        tune[1].eq_exit  = $test$plusargs("swap_thresh") ? 16'd25000 : 16'd50000;
      end
      3: begin
        tune[0].cma_step = 5'd16;
        tune[0].lms_step = 5'd14;
        tune[1].cma_step = 5'd15;
        tune[0].phase_wide = '{
            kp_mantissa: 4'd5,
            kp_shift: 5'd6,
            ki_mantissa: 4'd3,
            ki_shift: 5'd12
        };
        tune[0].phase_narrow = '{
            kp_mantissa: 4'd7,
            kp_shift: 5'd9,
            ki_mantissa: 4'd9,
            ki_shift: 5'd18
        };
        tune[0].carrier_trk = '{
            kp_mantissa: 4'd9,
            kp_shift: 5'd12,
            ki_mantissa: 4'd7,
            ki_shift: 5'd19
        };
        tune[0].offload_shift = 5'd8;
      end
      // Errors of overloaded symbols are dropped, so only a large step
      // drives the taps into saturation.
      // Full gains drive the loop filter into its clamps as well, the
      // frequency term on the channels without offload and the post on the
      // others.
      4: begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          tune[c].cma_step = 5'd2;
          tune[c].lms_step = 5'd2;
          tune[c].phase_wide = '{
              kp_mantissa: 4'd15,
              kp_shift: 5'd0,
              ki_mantissa: 4'd15,
              ki_shift: 5'd0
          };
          tune[c].phase_narrow = tune[c].phase_wide;
          tune[c].carrier_trk = tune[c].phase_wide;
          tune[c].offload_shift = 5'd0;
        end
      end
      default: ;
    endcase

    tune_plan = tune;

    // the package's reset constants against the note
    if (PHASE_GAIN_WIDE_RESET != NOTE_WIDE || PHASE_GAIN_NARROW_RESET != NOTE_NARROW
        || OFFLOAD_SHIFT_RESET != NOTE_OFFLOAD)
      report_error("phase-loop reset constants of the package differ from the note");

    rst_n = 1'b0;
    restart = '0;
    tok_valid = 1'b0;
    tok = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (frame = 0; frame < frames; frame++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        logic  collide_here;
        logic  collide_next;
        cplx_t sample;
        int s_re, s_im, d_re, d_im, d_hold, post_valid, post;

        // The second-last channel ends its slot on an on-time sample and the last channel starts with one.
        collide_here = (frame % 3 == 1);
        collide_next = ((frame + 1) % 3 == 1);
        plan_slot(ch, (ch == NUM_CHANNELS - 2) && collide_here,
                  (ch == NUM_CHANNELS - 1) && collide_next, plan_valid, plan_strobe);
        if (ch == NUM_CHANNELS - 1 && collide_here && plan_valid[0] && plan_strobe[0]) collisions++;

        if (loop_setting() && frame == STEP_FRAME) eqs_step(ch, phase_step[ch]);
        if (loop_setting() && frame == ((cfg == 8) ? FALLBACK_FORCED + 2 : JUMP_FRAME))
          eqs_offset(ch, offset_after[ch]);
        if (cfg == 7 && ch < 2 && frame inside {hold_frame[0], hold_frame[1], hold_frame[2]})
          hold_left[ch] = HOLD_BEATS;

        restart_here = (ch == 0 && frame == restart0_frame) || (ch == 1 && frame == restart1_frame);
        restart_beat = SLOT_BEATS - 1;
        for (int b = SLOT_BEATS - 1; b >= RESTART_FROM_BEAT; b--)
        if (plan_strobe[b]) restart_beat = b;
        for (int beat = 0; beat < SLOT_BEATS; beat++) begin
          tok_t t;
          logic held;
          int   cut;
          if (frame == RESET_FRAME && ch == 1 && beat == 5) begin
            block_reset();
            break;
          end

          // settings of the slot, as the stage samples them at its swap, and
          // the derotator's mailbox read
          if (beat == 0) begin
            eqm_slot(ch, int'(order[ch]), int'(dfe[ch]), int'(planned[ch].eq_mode),
                     int'(tune_plan[ch].cma_step), int'(tune_plan[ch].lms_step),
                     int'(planned[ch].carrier_enable), int'(planned[ch].carrier_track),
                     int'(tune_plan[ch].phase_wide), int'(tune_plan[ch].phase_narrow),
                     int'(tune_plan[ch].carrier_trk), int'(tune_plan[ch].offload_shift));
            eqs_slot(ch, int'(planned[ch].carrier_enable && planned[ch].carrier_track));
          end

          // a hold span starts at beat 5 of its slot
          held = 1'b0;
          if (hold_left[ch] > 0 && (hold_left[ch] < HOLD_BEATS || beat >= 5)) begin
            held = 1'b1;
            hold_left[ch]--;
            held_tokens++;
          end

          t = '0;
          t.hdr.chan = chan_t'(ch);
          t.hdr.epoch = epoch_t'(epoch[ch]);
          t.hdr.beat = BEAT_W'(beat);
          t.hdr.first = (beat == 0);
          t.hdr.last = (beat == SLOT_BEATS - 1);
          t.data_valid = plan_valid[beat];
          t.strobe = plan_strobe[beat];
          t.hold = held;
          // Symbols in flight at a restart: the cycles from each one's first
          // read S to the restart. A symbol completed in beat 2k or 2k + 1
          // starts 3 cycles after the token of beat 2k + 1.
          cut = EQM_NO_RESTART;
          if (restart_here) begin
            int restart_at;
            restart_at = BEAT_CYCLES * restart_beat + restart_delay[ch];
            if (BEAT_CYCLES * beat + SAMPLE_ENTRY <= restart_at)
              cut = restart_at - (BEAT_CYCLES * ((beat | 1) + 1));
            else if (beat == restart_beat && plan_strobe[beat]) late_samples++;
          end
          if (plan_strobe[beat]) strobe_starts[ch].push_back(cut >= 0);
          if (plan_valid[beat]) make_sample(ch, plan_strobe[beat], held, sample);
          else sample = '{re: 16'($urandom), im: 16'($urandom)};
          t.data = sample;
          if (eqm_sample(
                  ch,
                  int'(plan_valid[beat]),
                  int'(sample.re),
                  int'(sample.im),
                  int'(plan_strobe[beat]),
                  int'(held),
                  cut,
                  s_re,
                  s_im,
                  d_re,
                  d_im,
                  d_hold,
                  post_valid,
                  post
              ) != 0)
            dec_queue[ch].push_back('{epoch[ch], s_re, s_im, d_re, d_im, d_hold, post_valid,
                                    cut <= DECISION_AFTER_S});
          if (post_valid != 0) begin
            foff_queue[ch].push_back('{epoch[ch], post});
            eqs_post(ch, post);
          end

          tok_valid <= 1'b1;
          tok <= t;

          // A change of the loop controls inside the channel's own slot must
          // wait for its next slot, so scramble them here.
          if (beat == 3) begin
            loopctl[ch] <= loopctl_t'($urandom);
            scramble_tune(ch);
          end

          // loop controls of the next channel, well ahead of its slot
          if (beat == 8) begin
            int next_ch;
            int next_frame;
            next_ch = (ch + 1) % NUM_CHANNELS;
            next_frame = (next_ch == 0) ? frame + 1 : frame;
            planned[next_ch] = loopctl_of(next_ch, next_frame);
            loopctl[next_ch] <= planned[next_ch];
            tune[next_ch] <= tune_plan[next_ch];
          end

          @(posedge clk);
          tok_valid <= 1'b0;

          // A restart in the channel's own slot, one or two cycles after an
          // on-time token
          if (beat == restart_beat && restart_here) begin
            fork
              begin
                automatic int restart_ch = ch;
                repeat (restart_delay[restart_ch] - 1) @(posedge clk);
                restart[restart_ch] <= 1'b1;
                reset_due[restart_ch] = 1'b1;
                @(posedge clk);
                restart[restart_ch] <= 1'b0;
              end
            join_none
          end
          repeat (BEAT_CYCLES - 1) @(posedge clk);
        end
        if (frame == RESET_FRAME && ch == 1) break;
        seen[ch] = 1'b1;

        // a frame-lock fall drops EQ_DD
        if (loop_setting() && frame == DROP_FRAME && eq_dd[ch]) begin
          eq_dd[ch] = 1'b0;
          good_run[ch] = 0;
          dd_falls++;
        end
      end
    end

    // Empty slots keep the swaps going while the last results drain. Their
    // posts follow the loop controls of their own swap, as every post does.
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      loopctl[c] <= planned[c];
      tune[c] <= tune_plan[c];
    end
    for (int slot = 0; slot < 2 * NUM_CHANNELS; slot++) begin
      for (int beat = 0; beat < SLOT_BEATS; beat++) begin
        tok_t t;
        if (beat == 0) begin
          int c;
          c = slot % NUM_CHANNELS;
          eqm_slot(c, int'(order[c]), int'(dfe[c]), int'(planned[c].eq_mode),
                   int'(tune_plan[c].cma_step), int'(tune_plan[c].lms_step),
                   int'(planned[c].carrier_enable), int'(planned[c].carrier_track),
                   int'(tune_plan[c].phase_wide), int'(tune_plan[c].phase_narrow),
                   int'(tune_plan[c].carrier_trk), int'(tune_plan[c].offload_shift));
        end
        t = '0;
        t.hdr.chan = chan_t'(slot % NUM_CHANNELS);
        t.hdr.epoch = epoch_t'(epoch[slot%NUM_CHANNELS]);
        t.hdr.beat = BEAT_W'(beat);
        t.hdr.first = (beat == 0);
        t.hdr.last = (beat == SLOT_BEATS - 1);
        tok_valid <= 1'b1;
        tok <= t;
        @(posedge clk);
        tok_valid <= 1'b0;
        repeat (BEAT_CYCLES - 1) @(posedge clk);
      end
    end
    finish_test();
  end

  // DECISION AND OFFLOAD CHECKS
  // The latency from the completing token is 18 cycles for an odd beat and
  // 21 for an even one, and the post follows its decision by 5 cycles.
  localparam int LATENCY_ODD = 18;
  localparam int LATENCY_EVEN = 21;
  localparam int POST_AFTER_DECISION = 5;
  localparam int SYMBOL_SPACING = 6;

  int strobe_cycle[NUM_CHANNELS][$];  // cycle at which each decision is due
  bit strobe_starts[NUM_CHANNELS][$];  // whether each planned symbol starts its sweep
  int post_cycle[NUM_CHANNELS][$];  // and each post
  int last_dec_valid = -SYMBOL_SPACING;
  int last_post_valid = -SYMBOL_SPACING;
  int latency_checks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && tok_valid && tok.data_valid && tok.strobe && int'(tok.hdr.chan) < NUM_CHANNELS) begin
      if (strobe_starts[int'(tok.hdr.chan)].size() == 0) begin
        report_error("on-time token that the stimulus did not plan");
      end else if (strobe_starts[int'(tok.hdr.chan)].pop_front()) begin
        strobe_cycle[int'(tok.hdr.chan)].push_back(
            cycle + (tok.hdr.beat[0] ? LATENCY_ODD : LATENCY_EVEN));
      end else begin
        never_started++;
      end
    end
    if (rst_n && dec_valid) begin
      int ch;
      expect_t e;
      ch = int'(dec.chan);
      decisions++;
      last_dec_cycle <= cycle;
      if (cycle - last_dec_valid < SYMBOL_SPACING)
        report_error($sformatf("decisions %0d cycles apart", cycle - last_dec_valid));
      last_dec_valid = cycle;
      if (ch >= NUM_CHANNELS || dec_queue[ch].size() == 0) begin
        report_error($sformatf("unexpected decision on channel %0d", ch));
      end else begin
        e = dec_queue[ch].pop_front();
        if (strobe_cycle[ch].size() != 0) begin
          int due;
          due = strobe_cycle[ch].pop_front();
          latency_checks++;
          if (cycle != due)
            report_error($sformatf("ch %0d decision at cycle %0d, due at %0d", ch, cycle, due));
        end
        if (e.posted != 0) post_cycle[ch].push_back(cycle + POST_AFTER_DECISION);
        if (dec.slicer_in.re == 16'sh7fff || dec.slicer_in.re == 16'sh8000) saturated_inputs++;
        if (dec.hold) begin
          held_decisions++;
          slot_held_seen[ch] = 1'b1;
        end
        if (e.cancelled) cancelled_decisions++;
        if (int'(dec.epoch) != (e.epoch % 16) || int'(dec.hold) != e.hold || (!e.cancelled && (
            int'(dec.slicer_in.re) != e.s_re || int'(dec.slicer_in.im) != e.s_im
            || int'(dec.re) != e.d_re || int'(dec.im) != e.d_im))) begin
          report_error($sformatf(
                       "ch %0d decision: got epoch %0d in (%0d,%0d) level (%0d,%0d) hold %0d, expected epoch %0d in (%0d,%0d) level (%0d,%0d) hold %0d",
                       ch,
                       dec.epoch,
                       dec.slicer_in.re,
                       dec.slicer_in.im,
                       dec.re,
                       dec.im,
                       dec.hold,
                       e.epoch % 16,
                       e.s_re,
                       e.s_im,
                       e.d_re,
                       e.d_im,
                       e.hold
                       ));
        end
      end
    end
    if (rst_n && foff_valid) begin
      int ch;
      foff_expect_t e;
      ch = int'(foff_chan);
      foff_posts++;
      if (cycle - last_post_valid < SYMBOL_SPACING)
        report_error($sformatf("offload posts %0d cycles apart", cycle - last_post_valid));
      last_post_valid = cycle;
      if (ch < NUM_CHANNELS && post_cycle[ch].size() != 0) begin
        int due;
        due = post_cycle[ch].pop_front();
        if (cycle != due)
          report_error($sformatf("ch %0d offload post at cycle %0d, due at %0d", ch, cycle, due));
      end
      if (ch < NUM_CHANNELS) post_sum[ch] += int'(foff);
      if (foff == 24'sh7fffff || foff == 24'sh800000) saturated_posts++;
      if (ch >= NUM_CHANNELS || foff_queue[ch].size() == 0) begin
        report_error($sformatf("unexpected offload post on channel %0d", ch));
      end else begin
        e = foff_queue[ch].pop_front();
        if (int'(foff) != e.value || int'(foff_epoch) != e.epoch % 16)
          report_error($sformatf(
                       "ch %0d offload post %0d epoch %0d, expected %0d epoch %0d",
                       ch,
                       foff,
                       foff_epoch,
                       e.value,
                       e.epoch % 16
                       ));
      end
    end
  end

  // CONTEXT CHECK AT THE END OF EACH DRAIN WINDOW
  // Every result of the slot, including the trailing ones, must have landed in
  // the retired set of its own channel by now.
  logic retired_open_d;

  always @(posedge clk) begin
    retired_open_d <= dut.u_ctx.o_retired_open;
    if (rst_n && retired_open_d && !dut.u_ctx.o_retired_open) begin
      int ch;
      ch = int'(dut.u_ctx.o_retired_chan);
      if (ch < NUM_CHANNELS && seen[ch]) begin
        check_context(ch, ctx_bits_t'(dut.u_ctx.o_retired));
        post_expect[ch].check = 1'b1;
        post_expect[ch].epoch = epoch[ch];
        post_expect[ch].flags = eqm_lock(ch, int'(tune[ch].eq_enter), int'(tune[ch].eq_exit));
        // the phase loop's carrier verdict: narrow past its trial good, wide
        // bad, the trial or a held slot neither
        post_expect[ch].carrier = eqm_loop(ch, LOOP_HELD) != 0 ? 0 :
            eqm_loop(ch, LOOP_GEAR) == 0 ? 2 : eqm_loop(ch, LOOP_SETTLE) == SETTLE_FULL ? 1 : 0;
        sequence_post(ch, post_expect[ch].flags);
        if (reset_due[ch]) begin
          level_triggers += eqm_triggers(ch);
          eqm_reset(ch);
          eqs_restart(ch);
          reset_due[ch]  = 1'b0;
          last_valid[ch] = 1'b0;
          epoch[ch]++;
          start_frame[ch] = frame + 1;
          last_gear[ch] = 0;
          eq_dd[ch] = 1'b0;
          good_run[ch] = 0;
          bad_run[ch] = 0;
          if (ch == 1) begin
            order[1] = order_after;
            dfe[1]   = dfe_after;
            mode[1].order <= order_after;
            mode[1].dfe   <= dfe_after;
          end
        end
      end
    end
  end

  // The lock runs of the acquisition sequencer: EQ_DD rises on a run of good
  // posts once the channel tracks, and falls on a run of bad ones.
  task automatic sequence_post(input int ch, input int flags);
    if (!loop_setting()) return;
    if (flags == 1) begin
      good_run[ch]++;
      bad_run[ch] = 0;
    end else if (flags == 2) begin
      bad_run[ch]++;
      good_run[ch] = 0;
    end else begin
      good_run[ch] = 0;
      bad_run[ch]  = 0;
    end
    if (eqm_loop(ch, LOOP_GEAR) != last_gear[ch]) begin
      last_gear[ch] = eqm_loop(ch, LOOP_GEAR);
      $display("ch %0d frame %0d: %s gear", ch, frame, last_gear[ch] != 0 ? "narrow" : "wide");
    end
    if (!eq_dd[ch] && good_run[ch] >= DD_LOCK_POSTS && planned[ch].carrier_track) begin
      eq_dd[ch] = 1'b1;
      dd_rises++;
      $display("ch %0d frame %0d: EQ_DD set", ch, frame);
    end
    if (eq_dd[ch] && bad_run[ch] >= DD_UNLOCK_POSTS) begin
      eq_dd[ch] = 1'b0;
      dd_falls++;
      $display("ch %0d frame %0d: EQ_DD cleared on bad posts", ch, frame);
    end
  endtask

  // LOCK POSTS
  always @(posedge clk) begin
    if (rst_n && lock_valid) begin
      int ch;
      int flags;
      ch = int'(lock.chan);
      flags = {30'd0, lock.bad, lock.good};
      if (flags == 1) posts_good++;
      if (flags == 2) posts_bad++;
      if (flags == 0) posts_between++;
      if (flags == 3)
        report_error($sformatf("ch %0d: lock post both good and bad, which the note excludes", ch));
      if (ch < NUM_CHANNELS && slot_held_seen[ch]) begin
        neutral_checks++;
        if (flags != 0)
          report_error($sformatf("ch %0d: lock post %0d for a slot with a held decision", ch, flags
                       ));
      end
      if (ch < NUM_CHANNELS) slot_held_seen[ch] = 1'b0;
      if (ch < NUM_CHANNELS && post_expect[ch].check) begin
        post_expect[ch].check = 1'b0;
        if ({lock_carrier.bad, lock_carrier.good} != 2'(post_expect[ch].carrier)
            || lock_carrier.chan != lock.chan || lock_carrier.epoch != lock.epoch)
          report_error($sformatf(
                       "ch %0d carrier verdict: good %0d bad %0d, expected %0d",
                       ch,
                       lock_carrier.good,
                       lock_carrier.bad,
                       post_expect[ch].carrier
                       ));
        if (int'(lock.epoch) != post_expect[ch].epoch % 16 || flags != post_expect[ch].flags)
          report_error($sformatf(
                       "ch %0d lock post: epoch %0d good %0d bad %0d, expected epoch %0d flags %0d",
                       ch,
                       lock.epoch,
                       lock.good,
                       lock.bad,
                       post_expect[ch].epoch % 16,
                       post_expect[ch].flags
                       ));
      end
    end
  end

  function automatic int field_of(input ctx_bits_t r, input int lsb, input int width,
                                  input bit is_signed);
    ctx_bits_t shifted;
    longint    value;
    shifted = r >> lsb;
    value   = longint'(shifted[63:0]) & ((64'sd1 <<< width) - 1);
    if (is_signed && value[width-1]) value = value - (64'sd1 <<< width);
    return int'(value);
  endfunction

  // Part of a complex field of 2 x width bits, real part above
  function automatic int part_of(input ctx_bits_t r, input int lsb, input int width,
                                 input int part);
    return field_of(r, (part != 0) ? lsb : lsb + width, width, 1'b1);
  endfunction

  task automatic check_context(input int ch, input ctx_bits_t ctx);
    int bad;
    bad = 0;
    ctx_checks++;
    if (field_of(ctx, COUNT_AT, 4, 0) != eqm_count(ch)) bad++;
    if (field_of(ctx, AVG_AT, 28, 0) != eqm_avg(ch)) bad++;
    for (int i = 0; i < LMS_DELAY; i++) begin
      if (field_of(ctx, TAG_AT + 2 * i, 2, 0) != eqm_err_mode(ch, i)) bad++;
      for (int part = 0; part < 2; part++) begin
        if (part_of(ctx, ERR_ROT_AT + 32 * i, 16, part) != eqm_err(ch, i, part)) bad++;
        if (part_of(ctx, ERR_FF_AT + 32 * i, 16, part) != eqm_err_ff(ch, i, part)) bad++;
      end
    end
    for (int i = 0; i < DEC_RING; i++) begin
      for (int part = 0; part < 2; part++)
      if (part_of(ctx, DEC_AT + 10 * i, 5, part) != eqm_dec(ch, i, part)) bad++;
    end
    for (int k = 0; k < NUM_TAPS; k++) begin
      if (part_of(ctx, FF_AT + 40 * k, 20, 0) inside {(1 << 19) - 1, -(1 << 19)}) saturated_taps++;
      for (int part = 0; part < 2; part++) begin
        if (part_of(ctx, FF_AT + 40 * k, 20, part) != eqm_tap(ch, k, part)) begin
          if (bad < 3)
            $display(
                "  tap %0d part %0d: %0d expected %0d",
                k,
                part,
                part_of(
                    ctx, FF_AT + 40 * k, 20, part
                ),
                eqm_tap(
                    ch, k, part
                )
            );
          bad++;
        end
      end
    end
    for (int k = 0; k < 8; k++) begin
      for (int part = 0; part < 2; part++) begin
        if (part_of(ctx, FB_AT + 40 * k, 20, part) != eqm_feedback(ch, k, part)) begin
          if (bad < 3)
            $display(
                "  feedback tap b_%0d part %0d: %0d expected %0d",
                k + 1,
                part,
                part_of(
                    ctx, FB_AT + 40 * k, 20, part
                ),
                eqm_feedback(
                    ch, k, part
                )
            );
          bad++;
        end
      end
    end
    for (int i = 0; i < LINE_LEN; i++) begin
      for (int part = 0; part < 2; part++)
      if (part_of(ctx, LINE_AT + 32 * i, 16, part) != eqm_line(ch, i, part)) bad++;
    end
    bad += check_loop(ch, ctx);
    if (bad != 0)
      report_error($sformatf("ch %0d context after its slot: %0d fields differ", ch, bad));
    check_hold(ch, ctx);
    last_ctx[ch]   = ctx;
    last_valid[ch] = 1'b1;
    post_sum[ch]   = 0;
  endtask

  // Phase loop and hold fields of the context against the model
  function automatic int check_loop(input int ch, input ctx_bits_t ctx);
    int bad;
    int got [18];
    got[LOOP_PHASE] = field_of(ctx, THETA_AT, 32, 0);
    got[LOOP_FREQ] = field_of(ctx, FREQ_AT, 29, 1);
    got[LOOP_GEAR] = field_of(ctx, GEAR_AT, 1, 0);
    got[LOOP_FIGURE] = field_of(ctx, FIGURE_AT, 32, 1);
    got[LOOP_HOLD] = field_of(ctx, HOLD_AT, 8, 0);
    got[LOOP_HELD] = field_of(ctx, HELD_AT, 1, 0);
    got[LOOP_QUAD_IM] = field_of(ctx, QUAD_AT, 8, 1);
    got[LOOP_QUAD_RE] = field_of(ctx, QUAD_AT + 8, 8, 1);
    got[LOOP_RING_MEAN0] = field_of(ctx, RING_MEAN_AT, 25, 0);
    got[LOOP_RING_MEAN1] = field_of(ctx, RING_MEAN_AT + 25, 25, 0);
    got[LOOP_RING_REF] = field_of(ctx, RING_REF_AT, 15, 0);
    got[LOOP_RING_COUNT] = field_of(ctx, RING_COUNT_AT, 10, 0);
    got[LOOP_SETTLED] = field_of(ctx, SETTLED_AT, 1, 0);
    got[LOOP_FROZEN] = field_of(ctx, FROZEN_AT, 1, 0);
    got[LOOP_LMS_LAST] = field_of(ctx, LMS_LAST_AT, 1, 0);
    got[LOOP_ADVANCE] = field_of(ctx, ADVANCE_AT, 30, 1);
    got[LOOP_SETTLE] = field_of(ctx, SETTLE_AT, 9, 0);
    if (got[LOOP_FREQ] inside {1 << 27, -(1 << 27)}) saturated_freqs++;
    bad = 0;
    for (int f = LOOP_PHASE; f <= LOOP_SETTLE; f++) begin
      if (f == LOOP_SLOT_HELD) continue;
      if (got[f] != eqm_loop(ch, f)) begin
        $display("  loop field %0d: %0d expected %0d", f, got[f], eqm_loop(ch, f));
        bad++;
      end
    end
    for (int i = 0; i < 4; i++) begin
      if (field_of(ctx, GAIN_AT + 20 * i, 20, 0) != eqm_gain(ch, i)) begin
        $display("  slicer gain G[%0d]: %0d expected %0d", i, field_of(ctx, GAIN_AT + 20 * i, 20, 0
                 ), eqm_gain(ch, i));
        bad++;
      end
    end
    if (field_of(ctx, LMS_AGE_AT, 10, 0) != eqm_lms_age(ch)) begin
      $display("  LMS age: %0d expected %0d", field_of(ctx, LMS_AGE_AT, 10, 0), eqm_lms_age(ch));
      bad++;
    end
    if (field_of(ctx, HANDED_AT, 1, 0) != eqm_handed(ch)) begin
      $display("  hand-over: %0d expected %0d", field_of(ctx, HANDED_AT, 1, 0), eqm_handed(ch));
      bad++;
    end
    if (field_of(ctx, LEVEL_AT, 16, 1) != eqm_level_avg(ch)) begin
      $display("  level average V: %0d expected %0d", field_of(ctx, LEVEL_AT, 16, 1),
               eqm_level_avg(ch));
      bad++;
    end
    if (field_of(ctx, OUTER_AT, 16, 1) != eqm_outer_avg(ch)) begin
      $display("  outer average W: %0d expected %0d", field_of(ctx, OUTER_AT, 16, 1),
               eqm_outer_avg(ch));
      bad++;
    end
    if (field_of(ctx, UP_AT, 1, 0) != eqm_self_up(ch)) begin
      $display("  self-hold direction u: %0d expected %0d", field_of(ctx, UP_AT, 1, 0),
               eqm_self_up(ch));
      bad++;
    end
    if (field_of(ctx, NOISE_AT, 21, 0) != eqm_noise_avg(ch)) begin
      $display("  noise mean N: %0d expected %0d", field_of(ctx, NOISE_AT, 21, 0), eqm_noise_avg(ch
               ));
      bad++;
    end
    if (field_of(ctx, REVERT_AT, 1, 0) != eqm_revert(ch)) begin
      $display("  restore period flag r: %0d expected %0d", field_of(ctx, REVERT_AT, 1, 0),
               eqm_revert(ch));
      bad++;
    end
    if (field_of(ctx, MOVED_AT, 1, 0) != eqm_self_moved(ch)) begin
      $display("  self-restore flag: %0d expected %0d", field_of(ctx, MOVED_AT, 1, 0),
               eqm_self_moved(ch));
      bad++;
    end
    if (field_of(ctx, SPREAD_AT, 19, 0) != eqm_spread_avg(ch)) begin
      $display("  spread average D: %0d expected %0d", field_of(ctx, SPREAD_AT, 19, 0),
               eqm_spread_avg(ch));
      bad++;
    end
    if (field_of(ctx, TURN_AT, 18, 1) != eqm_turn_avg(ch)) begin
      $display("  turn average R: %0d expected %0d", field_of(ctx, TURN_AT, 18, 1), eqm_turn_avg(ch
               ));
      bad++;
    end
    if (field_of(ctx, LOOP_MEAN_AT, 28, 1) != eqm_loop_mean(ch)) begin
      $display("  loop error mean E_m: %0d expected %0d", field_of(ctx, LOOP_MEAN_AT, 28, 1),
               eqm_loop_mean(ch));
      bad++;
    end
    if (field_of(ctx, SPREAD_LAST_AT, 12, 1) != eqm_spread_last(ch)) begin
      $display("  last normalized inner error: %0d expected %0d", field_of(
               ctx, SPREAD_LAST_AT, 12, 1), eqm_spread_last(ch));
      bad++;
    end
    if (field_of(ctx, TRACK_AT, 9, 0) != eqm_gain_track(ch)) begin
      $display("  gain tracking count: %0d expected %0d", field_of(ctx, TRACK_AT, 9, 0),
               eqm_gain_track(ch));
      bad++;
    end
    for (int i = 0; i < 4; i++) begin
      if (field_of(ctx, INDEX_AT + 10 * i, 10, 0) != eqm_index(ch, i)) begin
        $display("  rotator index P[%0d]: %0d expected %0d", i, field_of(ctx, INDEX_AT + 10 * i,
                                                                         10, 0), eqm_index(ch, i));
        bad++;
      end
    end
    return bad;
  endfunction

  // A slot whose symbols, and the four before them, all fell in a hold span
  // leaves the taps, the averages, the gear and E_m as the slot before left
  // them, and its frequency term moves by the offload posts and, with the
  // decision-directed detector, by the integral steps of the fed E_m / 2^8,
  // which the model reports.
  task automatic check_hold(input int ch, input ctx_bits_t ctx);
    int expected_freq;
    if (!last_valid[ch] || eqm_loop(ch, LOOP_SLOT_HELD) == 0) return;
    held_slot_checks++;
    if (ctx[FF_AT+:(NUM_TAPS+8)*40] != last_ctx[ch][FF_AT+:(NUM_TAPS+8)*40])
      report_error($sformatf("ch %0d: taps moved in a held slot", ch));
    if (ctx[GEAR_AT+:33] != last_ctx[ch][GEAR_AT+:33] || ctx[AVG_AT+:28] != last_ctx[ch][AVG_AT+:28])
      report_error($sformatf("ch %0d: an average or the gear moved in a held slot", ch));
    if (ctx[LOOP_MEAN_AT+:28] != last_ctx[ch][LOOP_MEAN_AT+:28])
      report_error($sformatf("ch %0d: loop error mean moved in a held slot", ch));
    expected_freq = field_of(last_ctx[ch], FREQ_AT, 29, 1) - post_sum[ch] + eqm_loop(ch, LOOP_FED);
    if (field_of(ctx, FREQ_AT, 29, 1) != expected_freq)
      report_error($sformatf(
                   "ch %0d: phase-loop frequency moved by other than its offload and fed steps in a held slot",
                   ch
                   ));
  endtask

  // Results still in flight are lost, and the scheduler starts again with
  // the first beat of channel 0 in the first cycle out of reset.
  task automatic block_reset();
    rst_n <= 1'b0;
    tok_valid <= 1'b0;
    repeat (2) @(posedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      dec_queue[c].delete();
      foff_queue[c].delete();
      strobe_cycle[c].delete();
      strobe_starts[c].delete();
      post_cycle[c].delete();
      level_triggers += eqm_triggers(c);
      eqm_reset(c);
      eqs_restart(c);
      seen[c] = 1'b0;
      reset_due[c] = 1'b0;
      last_valid[c] = 1'b0;
      slot_held_seen[c] = 1'b0;
      start_frame[c] = frame + 1;
      last_gear[c] = 0;
      eq_dd[c] = 1'b0;
      good_run[c] = 0;
      bad_run[c] = 0;
    end
    planned[0] = loopctl_of(0, frame + 1);
    loopctl[0] <= planned[0];
    tune[0] <= tune_plan[0];
    block_resets++;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic report_error(input string text);
    errors++;
    if (errors <= MAX_ERRORS) $error("%0d: %s", cycle, text);
  endtask

  // SELF-RESTORE CASES
  // Counted at the sweep starts of the stage, as the model keeps no count.
  int self_restores = 0;
  int reverts = 0;
  int reverts_outside = 0;
  int figure_caps = 0;
  int raising_holds = 0;
  int outer_triggers = 0;
  int bounded_sums = 0;
  int skipped_axes = 0;

  always @(posedge clk) begin
    if (rst_n && dut.go) begin
      self_restores += int'(dut.go_keep_gain);
      reverts += int'(dut.go_revert);
      reverts_outside += int'(dut.go_revert && !dut.slot_lms);
      figure_caps += int'(dut.go_cap);
      raising_holds += int'(dut.go_trigger && dut.go_up);
    end
    if (rst_n) begin
      outer_triggers += int'(dut.u_level.outer_fire);
      bounded_sums += int'(dut.u_gain.valid_r[17] && dut.u_gain.bound_r[17] && (dut.u_gain.self_sum_r > 512
                           || dut.u_gain.self_sum_r < -512));
      if (dut.u_gain.valid_r[16]) begin
        skipped_axes += int'(dut.u_gain.skip_re_r && dut.u_gain.error_re_r < 0)
            + int'(dut.u_gain.skip_im_r && dut.u_gain.error_im_r < 0);
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (rst_n && cycle > last_dec_cycle + WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no decision for %0d cycles", WATCHDOG_CYCLES);
    end
  end

  task automatic finish_test();
    int skipped_updates;
    int feedback_clears;
    int overload_drops;
    skipped_updates = eqm_stat(STAT_SKIPPED);
    feedback_clears = eqm_stat(STAT_FB_CLEARS);
    overload_drops  = eqm_stat(STAT_OVERLOADS);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (dec_queue[c].size() != 0)
        report_error($sformatf("ch %0d: %0d decisions never came", c, dec_queue[c].size()));
      if (foff_queue[c].size() != 0)
        report_error($sformatf("ch %0d: %0d offload posts never came", c, foff_queue[c].size()));
    end
    if (slots_7 == 0 || slots_8 == 0 || collisions == 0 || last_beat_symbols == 0 || block_resets == 0)
      report_error($sformatf(
                   "stimulus missed a case: 7-symbol slots %0d, 8-symbol slots %0d, collisions %0d",
                   slots_7,
                   slots_8,
                   collisions
                   ));
    $display(
        "cfg %0d, %0d channels: %0d decisions, %0d offload posts, %0d context checks, slots with 7 symbols %0d, with 8 %0d, collisions %0d",
        cfg, NUM_CHANNELS, decisions, foff_posts, ctx_checks, slots_7, slots_8, collisions);
    $display(
        "saturated slicer inputs %0d, saturated taps in context checks %0d, loop frequencies %0d, posts %0d",
        saturated_inputs, saturated_taps, saturated_freqs, saturated_posts);
    $display(
        "lock posts: good %0d, bad %0d (%0d of them by the wide gear in LMS alone), between %0d; decision latencies checked %0d",
        posts_good, posts_bad, eqm_stat(STAT_WIDE_BAD), posts_between, latency_checks);
    $display("bad posts between eq_exit and a higher eq_enter %0d", eqm_stat(STAT_SWAPPED_BAD));
    $display("rotations by 90, 180 or 270 degrees %0d", eqm_stat(STAT_AXIS_TURNS));
    $display(
        "updates skipped after a mode switch %0d, feedback clears %0d, kept in constant modulus %0d, overloads %0d",
        skipped_updates, feedback_clears, eqm_stat(STAT_FB_KEPT), overload_drops);
    $display(
        "phase loop: wide %0d, narrow %0d, decision directed %0d, to narrow %0d, to wide %0d; EQ_DD rises %0d, falls %0d",
        eqm_stat(STAT_WIDE), eqm_stat(STAT_NARROW), eqm_stat(STAT_DD), eqm_stat(STAT_TO_NARROW),
        eqm_stat(STAT_TO_WIDE), dd_rises, dd_falls);
    $display("ring-weighted detector: %0d updates, f held after a fallback in %0d", eqm_stat(
             STAT_RING), eqm_stat(STAT_FROZEN));
    $display(
        "hand-over kept in constant modulus for %0d symbols, given up on the figure %0d times, at the end of the count %0d times",
        eqm_stat(STAT_SPELL), eqm_stat(STAT_SPELL_FIGURE), eqm_stat(STAT_SPELL_END));
    $display(
        "hold: %0d tokens flagged, %0d symbols held, %0d decisions flagged, %0d held slots checked, %0d neutral posts checked",
        held_tokens, eqm_stat(STAT_HELD), held_decisions, held_slot_checks, neutral_checks);
    $display("slicer gain: %0d restore symbols, %0d symbols left a gain other than one", eqm_stat(
             STAT_RESTORE), eqm_stat(STAT_GAIN_OFF));
    for (int c = 0; c < NUM_CHANNELS; c++) level_triggers += eqm_triggers(c);
    $display(
        "level detector: %0d triggers, %0d gains kept, %0d reverts (%0d outside LMS), %0d figure caps",
        level_triggers, self_restores, reverts, reverts_outside, figure_caps);
    $display(
        "self-holds: %0d toward a higher gain, %0d triggers on W, %0d error sums bounded, %0d level-3 axes skipped",
        raising_holds, outer_triggers, bounded_sums, skipped_axes);
    for (int c = 0; c < NUM_CHANNELS && c < 2; c++)
      $display(
          "ch %0d: frequency left at the equalizer input %0.6f cycles per symbol",
          c,
          eqs_residual(
              c
          )
      );
    $display(
        "restarts: %0d decisions cancelled in flight, %0d symbols never started, %0d samples entered after the restart",
        cancelled_decisions, never_started, late_samples);
    // Moved restarts need only cancel a symbol in flight.
    if (cancelled_decisions == 0 || ((never_started == 0 || late_samples == 0)
        && restart_delay[0] == SAMPLE_ENTRY && restart_delay[1] == SAMPLE_ENTRY - 1))
      report_error(
          "no restart cancelled a symbol in flight, stopped one from starting or came before a sample entered");
    if (cfg == 4 && overload_drops == 0) report_error("no overloaded symbol");
    if (loop_setting() && eqm_stat(STAT_AXIS_TURNS) == 0)
      report_error("no rotation by a multiple of 90 degrees other than zero");
    if (cfg == 2 && !$test$plusargs("swap_thresh") && eqm_stat(STAT_WIDE_BAD) == 0)
      report_error("no bad post of an LMS slot in the wide gear with a figure below eq_exit");
    if ($test$plusargs("swap_thresh") && eqm_stat(STAT_SWAPPED_BAD) == 0)
      report_error("no bad post with a figure between eq_exit and the higher eq_enter");
    if (skipped_updates == 0 || feedback_clears == 0)
      report_error($sformatf(
                   "mode switch not exercised: %0d skipped updates, %0d feedback clears",
                   skipped_updates,
                   feedback_clears
                   ));
    if (cfg != 4 && (posts_good == 0 || posts_bad == 0 || posts_between == 0))
      report_error($sformatf(
                   "lock posts missed an outcome: good %0d, bad %0d, between %0d",
                   posts_good,
                   posts_bad,
                   posts_between
                   ));
    if (cfg == 4 && (saturated_inputs == 0 || saturated_taps == 0 || saturated_freqs == 0
        || saturated_posts == 0))
      report_error($sformatf(
                   "saturation not reached: %0d slicer inputs, %0d taps, %0d loop frequencies, %0d posts",
                   saturated_inputs,
                   saturated_taps,
                   saturated_freqs,
                   saturated_posts
                   ));
    if (loop_setting() && (eqm_stat(
            STAT_WIDE
        ) == 0 || eqm_stat(
            STAT_NARROW
        ) == 0 || (eqm_stat(
            STAT_DD
        ) == 0 && cfg != 8) || eqm_stat(
            STAT_TO_NARROW
        ) == 0 || eqm_stat(
            STAT_POSTS
        ) == 0 || dd_rises == 0))
      report_error("phase loop missed a gear, the switch to narrow, EQ_DD or an offload post");
    if (cfg == 8 && eqm_stat(STAT_FB_KEPT) == 0)
      report_error("no constant-modulus symbol applied kept feedback taps after the fallback");
    if (cfg == 8 && (eqm_stat(STAT_RING) == 0 || eqm_stat(STAT_FROZEN) == 0))
      report_error($sformatf(
                   "cross orders: %0d ring-weighted updates, %0d updates with f held after a fallback",
                   eqm_stat(
                       STAT_RING
                   ),
                   eqm_stat(
                       STAT_FROZEN
                   )
                   ));
    if (cfg >= 5 && cfg <= 7 && (eqm_stat(STAT_SPELL) == 0 || eqm_stat(STAT_SPELL_FIGURE) == 0))
      report_error($sformatf(
                   "constant modulus kept the hand-over for %0d symbols and gave it up on the figure %0d times",
                   eqm_stat(
                       STAT_SPELL
                   ),
                   eqm_stat(
                       STAT_SPELL_FIGURE
                   )
                   ));
    if (cfg == 5 && eqm_stat(STAT_TO_WIDE) == 0)
      report_error("phase loop never fell back to the wide gear after the frequency step");
    if (cfg == 7 && (held_decisions == 0 || held_slot_checks == 0 || neutral_checks == 0))
      report_error(
          "hold setting saw no held decision, no wholly held slot or no post of a held slot");
    if (cfg == 7 && (eqm_stat(STAT_RESTORE) == 0 || eqm_stat(STAT_GAIN_OFF) == 0))
      report_error("hold setting saw no amplitude restore in LMS");
    if (errors != 0) $fatal(1, "FAILED with %0d errors", errors);
    $display("PASSED");
    $finish;
  endtask

endmodule
