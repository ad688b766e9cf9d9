// Per-channel acquisition sequencer with lock hysteresis and automatic restart.
module dh_seq
  import dh_pkg::*;
  import dh_seq_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // CHANNEL CONTROL
    input logic     [NUM_CHANNELS-1:0] i_enable,
    input logic     [NUM_CHANNELS-1:0] i_restart,
    /* verilator lint_off UNUSEDSIGNAL */
    input mode_t    [NUM_CHANNELS-1:0] i_mode,
    input tune_t    [NUM_CHANNELS-1:0] i_tune,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NUM_CHANNELS-1:0] i_override,
    input loopctl_t [NUM_CHANNELS-1:0] i_loopctl_sw,

    // LOCK DETECTORS
    input logic                          i_agc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_post_t                    i_agc,
    input logic                          i_timing_valid,
    input lock_post_t                    i_timing,
    input logic                          i_carrier_valid,
    input lock_post_t                    i_carrier,
    input logic                          i_eq_valid,
    input lock_post_t                    i_eq,
    input lock_post_t                    i_eq_carrier,     // phase loop verdict, posted with i_eq
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [NUM_CHANNELS-1:0] i_frame_lock,
    input logic                          i_pkt_valid,
    input chan_t                         i_pkt_chan,

    // AGC GAIN
    input logic                         i_gain_valid,
    input chan_t                        i_gain_chan,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic signed [SEQ_GAIN_W-1:0] i_gain,        // compared in Q4.6
    /* verilator lint_on UNUSEDSIGNAL */

    // LOOP CONTROLS, LOCK STATE AND RESTART
    output loopctl_t       [NUM_CHANNELS-1:0]                  o_loopctl,
    output lock_t          [NUM_CHANNELS-1:0]                  o_lock,
    output logic           [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] o_state,
    output logic           [NUM_CHANNELS-1:0]                  o_restart_req,
    output restart_cause_e [NUM_CHANNELS-1:0]                  o_restart_cause,
    output logic           [NUM_CHANNELS-1:0]                  o_los_wait
);

  localparam int FRAME_CYCLES = NUM_CHANNELS * SLOT_CYCLES;
  localparam int FRAME_COUNT_W = $clog2(FRAME_CYCLES);

  // Loop controls of a state when the sequencer drives them
  function automatic loopctl_t state_loopctl(seq_state_e state, logic eq_dd);
    loopctl_t ctl;
    ctl = '0;
    ctl.eq_mode = EQ_HOLD;
    case (state)
      SEQ_FREQ: begin
        ctl.timing_enable = 1'b1;
        ctl.carrier_enable = 1'b1;
        ctl.eq_mode = EQ_CMA;
      end
      SEQ_PHASE, SEQ_FRAME, SEQ_TRACK: begin
        ctl.timing_enable = 1'b1;
        ctl.timing_track = 1'b1;
        ctl.carrier_enable = 1'b1;
        ctl.carrier_track = 1'b1;
        ctl.eq_mode = eq_dd ? EQ_LMS : EQ_CMA;
      end
      default: ;
    endcase
    return ctl;
  endfunction

  // FRAME TICK
  // Every channel has exactly one slot per frame, so one tick per frame
  // steps every timer by that channel's symbols per slot.
  logic [FRAME_COUNT_W-1:0] frame_count_r;
  logic                     tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_count_r <= '0;
      tick_r <= 1'b0;
    end else begin
      if (frame_count_r == FRAME_COUNT_W'(FRAME_CYCLES - 1)) begin
        frame_count_r <= '0;
      end else begin
        frame_count_r <= frame_count_r + 1'b1;
      end
      tick_r <= (frame_count_r == '0);
    end
  end

  // INPUT STAGE
  logic       [SEQ_DETECTORS-1:0]                    post_valid;
  lock_post_t [SEQ_DETECTORS-1:0]                    post;
  logic       [ NUM_CHANNELS-1:0][SEQ_DETECTORS-1:0] hit_nxt;
  logic       [ NUM_CHANNELS-1:0][SEQ_DETECTORS-1:0] hit_r;
  logic       [SEQ_DETECTORS-1:0]                    good_r;
  logic       [SEQ_DETECTORS-1:0]                    bad_r;
  logic       [ NUM_CHANNELS-1:0]                    pkt_nxt;
  logic       [ NUM_CHANNELS-1:0]                    pkt_r;
  logic       [ NUM_CHANNELS-1:0]                    frame_in_r;
  logic                                              loop_good_r;
  logic                                              loop_bad_r;

  assign post_valid[SEQ_DET_AGC] = i_agc_valid;
  assign post_valid[SEQ_DET_TIMING] = i_timing_valid;
  assign post_valid[SEQ_DET_CARRIER] = i_carrier_valid;
  assign post_valid[SEQ_DET_EQ] = i_eq_valid;
  assign post[SEQ_DET_AGC] = i_agc;
  assign post[SEQ_DET_TIMING] = i_timing;
  assign post[SEQ_DET_CARRIER] = i_carrier;
  assign post[SEQ_DET_EQ] = i_eq;

  // An input that meets its channel's restart belongs to the old acquisition
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int d = 0; d < SEQ_DETECTORS; d++) begin
        hit_nxt[c][d] = post_valid[d] && (post[d].chan == chan_t'(c)) && i_enable[c] && !i_restart[c];
      end
      pkt_nxt[c] = i_pkt_valid && (i_pkt_chan == chan_t'(c)) && i_enable[c] && !i_restart[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
      good_r <= '0;
      bad_r <= '0;
      loop_good_r <= 1'b0;
      loop_bad_r <= 1'b0;
      pkt_r <= '0;
      frame_in_r <= '0;
    end else begin
      hit_r <= hit_nxt;
      for (int d = 0; d < SEQ_DETECTORS; d++) begin
        good_r[d] <= post[d].good && !post[d].bad;
        bad_r[d]  <= post[d].bad && !post[d].good;
      end
      loop_good_r <= i_eq_carrier.good && !i_eq_carrier.bad;
      loop_bad_r <= i_eq_carrier.bad && !i_eq_carrier.good;
      pkt_r <= pkt_nxt;
      frame_in_r <= i_frame_lock & i_enable & ~i_restart;
    end
  end

  // GAIN MARGIN
  // A gain post is registered, then compared with its channel's held gain,
  // and the difference reaches the channel a cycle later.
  localparam int CH_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  logic        [        NUM_CHANNELS-1:0]                 gain_hit_nxt;
  logic        [        NUM_CHANNELS-1:0]                 gain_hit_r;
  logic        [        NUM_CHANNELS-1:0]                 diff_hit_r;
  logic signed [          SEQ_HELD_W-1:0]                 gain_r;
  logic        [                CH_W-1:0]                 gain_chan_r;
  logic signed [     SEQ_HELD_DIFF_W-1:0]                 diff_r;
  logic signed [        NUM_CHANNELS-1:0][SEQ_HELD_W-1:0] held_all;
  logic        [SEQ_SLEW_FRAMES_LOG2-1:0]                 slew_count_r;
  logic                                                   slew_r;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      gain_hit_nxt[c] = i_gain_valid && (i_gain_chan == chan_t'(c)) && i_enable[c] && !i_restart[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_hit_r <= '0;
      diff_hit_r <= '0;
    end else begin
      gain_hit_r <= gain_hit_nxt;
      diff_hit_r <= gain_hit_r & i_enable & ~i_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    gain_r      <= i_gain[SEQ_GAIN_W-1:SEQ_HELD_SHIFT];
    gain_chan_r <= i_gain_chan[CH_W-1:0];
    diff_r      <= SEQ_HELD_DIFF_W'(gain_r) - SEQ_HELD_DIFF_W'($signed(held_all[gain_chan_r]));
  end

  // Every channel posts once per frame, so a step in one frame of 64 moves
  // each held gain at most once in 64 posts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_count_r <= '0;
      slew_r <= 1'b0;
    end else if (tick_r) begin
      slew_count_r <= slew_count_r + 1'b1;
      slew_r <= (slew_count_r == '0);
    end
  end

  // CHANNELS
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    seq_run_t       [SEQ_DETECTORS-1:0] run_r;
    seq_run_t       [SEQ_DETECTORS-1:0] run_nxt;
    logic           [SEQ_DETECTORS-1:0] locked;
    logic           [SEQ_DETECTORS-1:0] unlocked;
    logic           [SEQ_DETECTORS-1:0] rise_allowed;
    logic           [SEQ_DETECTORS-1:0] det_lock_r;
    logic           [SEQ_DETECTORS-1:0] det_lock_nxt;
    logic                               frame_r;
    logic                               frame_nxt;
    logic                               ts_r;
    logic                               ts_nxt;
    seq_state_e                         state_r;
    seq_state_e                         state_nxt;
    logic           [  SEQ_TIMER_W-1:0] timer_r;
    logic           [  SEQ_TIMER_W-1:0] timer_nxt;
    logic           [  SEQ_TIMER_W-1:0] timer_sum;
    logic           [   SEQ_STEP_W-1:0] step;
    seq_symbols_t                       limit;
    logic                               limit_reached;
    logic                               front_end_step;
    logic                               los;
    logic                               request_r;
    logic                               request_nxt;
    restart_cause_e                     cause_r;
    restart_cause_e                     cause_nxt;
    logic                               pending_r;
    logic                               pending_nxt;
    logic                               clear;
    logic                               frame_fall;
    logic                               auto_restart;
    logic signed    [   SEQ_HELD_W-1:0] held_r;
    logic signed    [   SEQ_HELD_W-1:0] held_nxt;
    logic                               held_valid_r;
    logic                               held_valid_nxt;
    logic                               held_synced_r;
    logic                               held_synced_nxt;
    logic                               over_r;
    logic                               over_nxt;
    logic                               wait_r;
    logic                               wait_nxt;
    logic                               signal_back;
    logic                               handed_over;
    logic                               loop_seen_r;
    logic                               loop_seen_nxt;
    logic           [    SEQ_RUN_W-1:0] far_count_r;
    logic           [    SEQ_RUN_W-1:0] far_count_nxt;
    logic                               far;
    logic           [SEQ_DETECTORS-1:0] det_hit;
    logic           [SEQ_DETECTORS-1:0] det_good;
    logic           [SEQ_DETECTORS-1:0] det_bad;

    assign clear = !i_enable[c] || i_restart[c];
    assign auto_restart = i_restart[c] && pending_r;

    // CARRIER AFTER THE HAND-OVER
    // From PHASE on the band-edge loop is open and reads an echo's tilt, so
    // LOCK.CARRIER follows the phase loop's gear. Its wide posts count only
    // once the loop has reached the narrow gear since the hand-over, so the
    // pull-in after it drops nothing. The band-edge posts then only restart
    // the channel when their residual stays past the tracking limit.
    assign handed_over = !i_override[c] && (state_r inside {SEQ_PHASE, SEQ_FRAME, SEQ_TRACK});

    always_comb begin
      det_hit  = hit_r[c];
      det_good = good_r;
      det_bad  = bad_r;
      if (handed_over) begin
        det_hit[SEQ_DET_CARRIER]  = hit_r[c][SEQ_DET_EQ];
        det_good[SEQ_DET_CARRIER] = loop_good_r;
        det_bad[SEQ_DET_CARRIER]  = loop_bad_r && loop_seen_r;
      end

      loop_seen_nxt = handed_over && (loop_seen_r || (hit_r[c][SEQ_DET_EQ] && loop_good_r));

      far_count_nxt = far_count_r;
      if (handed_over && hit_r[c][SEQ_DET_CARRIER]) begin
        if (!bad_r[SEQ_DET_CARRIER]) begin
          far_count_nxt = '0;
        end else if (far_count_r != '1) begin
          far_count_nxt = far_count_r + 1'b1;
        end
      end
      if (clear || !handed_over) begin
        loop_seen_nxt = 1'b0;
        far_count_nxt = '0;
      end
      far = far_count_r >= SEQ_CARRIER_UNLOCK_POSTS;
    end
    assign frame_fall = frame_r && !frame_in_r[c];

    // LOCK RUNS AND BITS
    always_comb begin
      for (int d = 0; d < SEQ_DETECTORS; d++) begin
        run_nxt[d] = run_r[d];
        if (det_hit[d]) begin
          if (!det_good[d] && !det_bad[d]) begin
            run_nxt[d] = '0;
          end else if ((run_r[d].count != '0) && (run_r[d].good == det_good[d])) begin
            if (run_r[d].count != '1) begin
              run_nxt[d].count = run_r[d].count + 1'b1;
            end
          end else begin
            run_nxt[d].good  = det_good[d];
            run_nxt[d].count = SEQ_RUN_W'(1);
          end
        end
      end

      // A frame lock fall ends the equalizer's good run
      if (frame_fall) begin
        run_nxt[SEQ_DET_EQ] = '0;
      end
      if (clear) begin
        run_nxt = '0;
      end

      for (int d = 0; d < SEQ_DETECTORS; d++) begin
        locked[d] = run_nxt[d].good && (run_nxt[d].count >= SEQ_LOCK_POSTS[d]);
        unlocked[d] = !run_nxt[d].good && (run_nxt[d].count >= SEQ_UNLOCK_POSTS[d]);
        rise_allowed[d] = 1'b1;
      end
      rise_allowed[SEQ_DET_EQ] = i_override[c] || (state_r == SEQ_PHASE) ||
          (state_r == SEQ_FRAME) || (state_r == SEQ_TRACK);

      for (int d = 0; d < SEQ_DETECTORS; d++) begin
        if (det_lock_r[d]) begin
          det_lock_nxt[d] = !unlocked[d];
        end else begin
          det_lock_nxt[d] = locked[d] && rise_allowed[d];
        end
      end
      if (frame_fall) begin
        det_lock_nxt[SEQ_DET_EQ] = 1'b0;
      end

      frame_nxt = frame_in_r[c];
      ts_nxt = frame_in_r[c] && (ts_r || pkt_r[c]);

      if (clear) begin
        det_lock_nxt = '0;
        frame_nxt = 1'b0;
        ts_nxt = 1'b0;
      end
    end

    // STATE
    always_comb begin
      state_nxt = state_r;
      if (clear) begin
        state_nxt = i_enable[c] ? SEQ_AGC : SEQ_IDLE;
      end else if (!i_override[c] && !wait_r) begin
        case (state_r)
          SEQ_IDLE:  state_nxt = SEQ_AGC;
          SEQ_AGC: begin
            if (frame_r) begin
              state_nxt = SEQ_TRACK;
            end else if (det_lock_r[SEQ_DET_AGC]) begin
              state_nxt = SEQ_FREQ;
            end
          end
          SEQ_FREQ: begin
            if (frame_r) begin
              state_nxt = SEQ_TRACK;
            end else if (det_lock_r[SEQ_DET_TIMING] && det_lock_r[SEQ_DET_CARRIER]) begin
              state_nxt = SEQ_PHASE;
            end
          end
          SEQ_PHASE: begin
            if (frame_r) begin
              state_nxt = SEQ_TRACK;
            end else if (det_lock_r[SEQ_DET_EQ]) begin
              state_nxt = SEQ_FRAME;
            end
          end
          SEQ_FRAME: begin
            if (frame_r) begin
              state_nxt = SEQ_TRACK;
            end
          end
          SEQ_TRACK: ;
          default:   state_nxt = SEQ_AGC;
        endcase
      end
    end

    // STEP TIMER
    // The timer stops at 2^16 symbols, beyond every limit, so the sum never wraps.
    always_comb begin
      case (i_mode[c].decim)
        DECIM_2: step = SEQ_STEP_W'(i_mode[c].ratio >> (SEQ_RATIO_SHIFT + 1));
        DECIM_4: step = SEQ_STEP_W'(i_mode[c].ratio >> (SEQ_RATIO_SHIFT + 2));
        default: step = SEQ_STEP_W'(i_mode[c].ratio >> SEQ_RATIO_SHIFT);
      endcase
      timer_sum = timer_r + SEQ_TIMER_W'(step);

      // AGC, FREQ and PHASE share one timer from the start, so a step that
      // ends early leaves its time to the next.
      front_end_step = ((state_r == SEQ_AGC) && (state_nxt == SEQ_FREQ)) ||
          ((state_r == SEQ_FREQ) && (state_nxt == SEQ_PHASE));

      timer_nxt = timer_r;
      if (clear || i_override[c] || wait_r || ((state_nxt != state_r) && !front_end_step) ||
          ((state_r == SEQ_TRACK) && frame_r)) begin
        timer_nxt = '0;
      end else if (tick_r && !timer_r[SEQ_TIMER_W-1]) begin
        timer_nxt = timer_sum;
      end
    end

    // RESTART REQUEST
    always_comb begin
      case (state_r)
        SEQ_AGC:   limit = SEQ_AGC_LIMIT;
        SEQ_FREQ:  limit = SEQ_FREQ_LIMIT;
        SEQ_PHASE: limit = SEQ_PHASE_LIMIT;
        SEQ_FRAME: limit = seq_frame_limit(i_mode[c].order);
        default:   limit = SEQ_TIMER_WHOLE_W'(i_tune[c].frame_timeout);
      endcase
      limit_reached = (timer_r[SEQ_TIMER_W-1-:SEQ_TIMER_WHOLE_W] >= limit);
      // The margin rule waits for LOCK.TS to fall. A level step that keeps
      // the stream is a new level, and the held gain follows it too slowly
      // for a second step within about 10 ms.
      los = (over_r && !ts_r) ||
          (!run_r[SEQ_DET_AGC].good && (run_r[SEQ_DET_AGC].count >= SEQ_AGC_UNLOCK_POSTS));

      request_nxt = 1'b0;
      cause_nxt = cause_r;
      if (!clear && !i_override[c]) begin
        case (state_r)
          SEQ_AGC, SEQ_FREQ, SEQ_PHASE, SEQ_FRAME: begin
            request_nxt = los || far || (limit_reached && (state_nxt == state_r));
            cause_nxt   = los ? CAUSE_LOS : far ? CAUSE_CARRIER : CAUSE_ACQ_TIMEOUT;
          end
          SEQ_TRACK: begin
            request_nxt = los || far || (limit_reached && !frame_r);
            cause_nxt   = los ? CAUSE_LOS : far ? CAUSE_CARRIER : CAUSE_FRAME_TIMEOUT;
          end
          default: ;
        endcase
      end

      // A channel that waits for its signal asks for nothing
      if (wait_r) begin
        request_nxt = 1'b0;
        cause_nxt   = cause_r;
      end
    end

    // HELD GAIN
    // While LOCK.TS is set the held gain follows the AGC gain by one step of
    // 2^-6 (0.09 dB) in 64 posts, 1.5 dB per millisecond. The frame sync needs several packets to
    // drop lock after the carrier goes, while the AGC lifts the noise within
    // a few dozen symbols, so a held gain that took every post would follow
    // the noise up and hide the loss. The first post of a lock takes the gain
    // whole. An automatic restart keeps the held gain, a stop or a software
    // start drops it.
    assign held_all[c] = held_r;

    always_comb begin
      held_nxt = held_r;
      held_valid_nxt = held_valid_r;
      held_synced_nxt = held_synced_r && ts_r;
      if (diff_hit_r[c] && ts_r) begin
        held_valid_nxt  = 1'b1;
        held_synced_nxt = 1'b1;
        if (!held_synced_r) begin
          held_nxt = SEQ_HELD_W'(diff_r + SEQ_HELD_DIFF_W'(held_r));
        end else if (!slew_r) begin
          held_nxt = held_r;
        end else if (diff_r > 0) begin
          held_nxt = held_r + 1'b1;
        end else if (diff_r < 0) begin
          held_nxt = held_r - 1'b1;
        end
      end
      if (!i_enable[c] || (i_restart[c] && !pending_r)) begin
        held_valid_nxt  = 1'b0;
        held_synced_nxt = 1'b0;
      end
    end

    // LOSS-OF-SIGNAL WAIT
    // The restart of a loss of signal leaves the channel in AGC with its timer
    // stopped until the AGC has settled again inside the margin.
    always_comb begin
      over_nxt = over_r;
      if (diff_hit_r[c]) begin
        over_nxt = held_valid_r &&
            (diff_r > $signed({1'b0, i_tune[c].los_margin[SEQ_GAIN_W-1:SEQ_HELD_SHIFT]}));
      end
      if (!i_enable[c] || (i_restart[c] && !pending_r)) begin
        over_nxt = 1'b0;
      end

      signal_back = run_r[SEQ_DET_AGC].good && (run_r[SEQ_DET_AGC].count >= SEQ_AGC_LOCK_POSTS) &&
          !over_r;
      wait_nxt = wait_r && !signal_back;
      if (auto_restart && (cause_r == CAUSE_LOS)) begin
        wait_nxt = 1'b1;
      end else if (clear) begin
        wait_nxt = 1'b0;
      end
    end

    assign o_restart_req[c] = request_r && !pending_r && i_enable[c] && !i_override[c] && !i_restart[c];
    assign pending_nxt = !clear && (pending_r || o_restart_req[c]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        run_r <= '0;
        far_count_r <= '0;
        loop_seen_r <= 1'b0;
        det_lock_r <= '0;
        frame_r <= 1'b0;
        ts_r <= 1'b0;
        state_r <= SEQ_IDLE;
        timer_r <= '0;
        request_r <= 1'b0;
        cause_r <= CAUSE_LOS;
        pending_r <= 1'b0;
        held_r <= '0;
        held_valid_r <= 1'b0;
        held_synced_r <= 1'b0;
        over_r <= 1'b0;
        wait_r <= 1'b0;
      end else begin
        run_r <= run_nxt;
        far_count_r <= far_count_nxt;
        loop_seen_r <= loop_seen_nxt;
        det_lock_r <= det_lock_nxt;
        frame_r <= frame_nxt;
        ts_r <= ts_nxt;
        state_r <= state_nxt;
        timer_r <= timer_nxt;
        request_r <= request_nxt;
        cause_r <= cause_nxt;
        pending_r <= pending_nxt;
        held_r <= held_nxt;
        held_valid_r <= held_valid_nxt;
        held_synced_r <= held_synced_nxt;
        over_r <= over_nxt;
        wait_r <= wait_nxt;
      end
    end

    // OUTPUTS
    assign o_loopctl[c] = i_override[c] ? i_loopctl_sw[c] : state_loopctl(
        state_r, det_lock_r[SEQ_DET_EQ]
    );
    assign o_lock[c].agc = det_lock_r[SEQ_DET_AGC];
    assign o_lock[c].timing = det_lock_r[SEQ_DET_TIMING];
    assign o_lock[c].carrier = det_lock_r[SEQ_DET_CARRIER];
    assign o_lock[c].eq_dd = det_lock_r[SEQ_DET_EQ];
    assign o_lock[c].frame = frame_r;
    assign o_lock[c].ts = ts_r;
    assign o_state[c] = state_r;
    assign o_restart_cause[c] = cause_r;
    assign o_los_wait[c] = wait_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    a_no_request_while_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_chan[c].wait_r |-> !o_restart_req[c])
    else $error("dh_seq: restart request for channel %0d while it waits for its signal", c);

    a_held_only_with_ts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
        g_chan[c].held_r
    ) |-> $past(
        g_chan[c].ts_r
    ))
    else $error("dh_seq: held gain of channel %0d changed without transport-stream lock", c);

    a_wait_in_agc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_chan[c].wait_r && !i_override[c] |-> (o_state[c] == SEQ_AGC) && (g_chan[c].timer_r == '0))
    else
      $error("dh_seq: channel %0d waits for its signal outside AGC or with its timer running", c);

    a_request_running :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_restart_req[c] |-> i_enable[c] && !i_override[c] && !i_restart[c])
    else
      $error("dh_seq: restart request for channel %0d while stopped, overridden or restarting", c);

    a_request_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_restart_req[c] |=> !o_restart_req[c] until (i_restart[c] || !i_enable[c]))
    else $error("dh_seq: second restart request for channel %0d before its restart", c);

    a_no_request_after_restart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart[c] |=> !o_restart_req[c])
    else $error("dh_seq: restart request for channel %0d in the cycle after its restart", c);

    a_restart_clears :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_restart[c] |=> (o_lock[c] == '0) && (o_state[c] inside {SEQ_IDLE, SEQ_AGC}))
    else $error("dh_seq: channel %0d keeps lock state across a restart", c);

    a_stopped_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_enable[c] |=> (o_lock[c] == '0) && (o_state[c] == SEQ_IDLE) && !o_restart_req[c])
    else $error("dh_seq: channel %0d not idle while stopped", c);

    a_lms_needs_dd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_override[c] && (o_loopctl[c].eq_mode == EQ_LMS) |-> o_lock[c].eq_dd)
    else $error("dh_seq: channel %0d equalizer in LMS without EQ_DD", c);

    a_override_passes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_override[c] |-> o_loopctl[c] == i_loopctl_sw[c])
    else $error("dh_seq: channel %0d loop controls differ from LOOPCTL under override", c);

    a_ts_needs_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock[c].ts |-> o_lock[c].frame)
    else $error("dh_seq: channel %0d transport-stream lock without frame lock", c);

    a_state_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_state[c] <= SEQ_STATE_W'(SEQ_TRACK))
    else $error("dh_seq: channel %0d in unused state %0d", c, o_state[c]);

    a_cause_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_restart_req[c] |-> o_restart_cause[c] inside {CAUSE_LOS, CAUSE_ACQ_TIMEOUT, CAUSE_FRAME_TIMEOUT,
        CAUSE_CARRIER})
    else $error("dh_seq: channel %0d restart request with cause %0d", c, o_restart_cause[c]);
  end

  a_post_chan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_agc_valid || (32'(i_agc.chan) < NUM_CHANNELS)) &&
      (!i_timing_valid || (32'(i_timing.chan) < NUM_CHANNELS)) &&
      (!i_carrier_valid || (32'(i_carrier.chan) < NUM_CHANNELS)) &&
      (!i_eq_valid || (32'(i_eq.chan) < NUM_CHANNELS)) &&
      (!i_pkt_valid || (32'(i_pkt_chan) < NUM_CHANNELS)))
  else $error("dh_seq: lock post or packet for a channel beyond the build");
`endif

endmodule
