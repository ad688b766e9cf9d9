// Fractionally spaced equalizer with carrier phase rotator, decision feedback, slicer and adaptation.
module dh_eq
  import dh_pkg::*;
  import dh_eq_pkg::*;
#(
    parameter  int NUM_CHANNELS = 8,
    localparam int CH_W         = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // CONTROL
    input logic     [NUM_CHANNELS-1:0] i_restart,
    input mode_t    [NUM_CHANNELS-1:0] i_mode,
    input loopctl_t [NUM_CHANNELS-1:0] i_loopctl,

    // MATCHED-FILTER TOKENS
    input logic i_tok_valid,
    input tok_t i_tok,

    // DECISIONS
    output logic o_dec_valid,
    output dec_t o_dec,

    // CARRIER FREQUENCY OFFLOAD
    output logic                     o_foff_valid,
    output chan_t                    o_foff_chan,
    output epoch_t                   o_foff_epoch,
    output logic signed [FOFF_W-1:0] o_foff,

    // TUNING
    /* verilator lint_off UNUSEDSIGNAL */
    input tune_t [NUM_CHANNELS-1:0] i_tune,
    /* verilator lint_on UNUSEDSIGNAL */

    // LOCK DETECTOR, AND THE PHASE LOOP'S CARRIER VERDICT POSTED WITH IT
    output logic       o_lock_valid,
    output lock_post_t o_lock,
    output lock_post_t o_lock_carrier
);

  // PIPELINE STAGES
  // Counted in cycles from the first read of a sweep.
  localparam int TAP_STAGE = 5;  // first half of the taps written back
  localparam int FB_OLD_STAGE = 8;  // second half written back, older feedback terms read
  localparam int SUM_STAGE = 9;  // last lane sum
  localparam int FB_NEW_STAGE = 10;  // newest decision, rotator index and feedback update read
  localparam int FB_WRITE_STAGE = 11;
  localparam int Z_STAGE = 14;  // slicer input
  localparam int DEC_STAGE = 15;
  localparam int POST_STAGE = 20;  // offload post
  localparam int LOOP_STAGE = 17;  // phase detector output
  localparam int STATE_STAGE = 18;  // phase loop state read
  localparam int ERR_STAGE = 21;  // errors written to the context
  localparam int PHASE_STAGE = 22;  // phase loop state written
  localparam int PIPE_LAST = PHASE_STAGE;
  localparam int SWAP_STAGE = 1;  // context swap after the last sweep of a slot
  // One cycle more than the last write needs, as margin on the store's count.
  localparam int DRAIN_CYCLES = PHASE_STAGE - SWAP_STAGE + 1;
  localparam int HALF_TAPS = NUM_TAPS / 2;
  localparam int RING_W = $clog2(PHASE_RING);
  localparam int ERR_RING_W = $clog2(LMS_DELAY);
  localparam int LEVEL_RING_W = $clog2(LEVEL_DELAY);
  localparam int LEVEL_STAGE = 17;  // V and N read
  localparam int TURN_STAGE = 16;  // R read

  function automatic logic signed [TAP_W-1:0] sat_tap(logic signed [DELTA_W:0] value);
    if (value > (DELTA_W + 1)'((1 << (TAP_W - 1)) - 1)) return TAP_W'((1 << (TAP_W - 1)) - 1);
    if (value < -(DELTA_W + 1)'(1 << (TAP_W - 1))) return TAP_W'(-(1 << (TAP_W - 1)));
    return value[TAP_W-1:0];
  endfunction

  // INPUT TOKENS
  logic [2:1] beat_valid_r;
  tok_t [2:1] beat_tok_r;
  logic       started_r;

  dh_beat_pipe #(
      .STAGES(2)
  ) u_beat_pipe (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tok_valid),
      .i_tok  (i_tok),
      .o_valid(beat_valid_r),
      .o_tok  (beat_tok_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (beat_valid_r[1] && beat_tok_r[1].hdr.first) begin
      started_r <= 1'b1;
    end
  end

  // CONTEXT STORE
  logic    swap;
  chan_t   work_chan;
  eq_ctx_t work;
  logic    work_we;
  eq_ctx_t work_d;
  chan_t   retired_chan;
  logic    retired_open;
  eq_ctx_t retired;
  logic    retired_we;
  eq_ctx_t retired_d;

  assign swap = beat_valid_r[1] && beat_tok_r[1].hdr.first;

  dh_ctx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (CTX_W),
      .WORD_W      (CTX_WORD_W),
      .DRAIN_CYCLES(DRAIN_CYCLES),
      .RESET_CTX   (fresh_ctx()),
      .MACRO       (CTX_MACRO)
  ) u_ctx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_swap        (swap),
      .i_swap_chan   (beat_tok_r[1].hdr.chan),
      .i_restart     (i_restart),
      .o_work_chan   (work_chan),
      .o_work        (work),
      .i_work_we     (work_we),
      .i_work_d      (work_d),
      .o_retired_chan(retired_chan),
      .o_retired_open(retired_open),
      .o_retired     (retired),
      .i_retired_we  (retired_we),
      .i_retired_d   (retired_d)
  );

  // A result goes to the set that holds its channel. Only the last sweep of a
  // slot reaches the retired set, from its third read on. Reads and writes
  // follow a flag of a swap since the sweep started, which saves the channel
  // compare on the widest selects, and assertions hold the two equal.
  function automatic logic in_work(chan_t chan, chan_t working);
    return chan == working;
  endfunction

  // A restart cancels the channel's symbols in flight from its own cycle on.
  // The channel field is wider than the index at fewer than eight channels.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic restarted(chan_t chan, logic [NUM_CHANNELS-1:0] restart);
    return restart[chan[CH_W-1:0]];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SLOT SETTINGS
  // The phase loop settings of the slot before are kept for the symbols of
  // that slot whose loop update runs after the swap.
  qam_e                    slot_order_r;
  logic                    slot_dfe_r;
  eq_mode_e                slot_eq_mode_r;
  eq_mode_e                last_eq_mode_r;  // of the slot before
  logic                    slot_lms;
  logic       [STEP_W-1:0] slot_step_r;
  phase_set_t              slot_set_r;
  phase_set_t              last_set_r;
  phase_set_t              swap_set;
  logic       [  CH_W-1:0] swap_index;
  eq_mode_e                swap_eq_mode;

  assign slot_lms     = slot_eq_mode_r == EQ_LMS;
  assign swap_index   = beat_tok_r[1].hdr.chan[CH_W-1:0];
  assign swap_eq_mode = i_loopctl[swap_index].eq_mode;

  always_comb begin
    swap_set.run = i_loopctl[swap_index].carrier_enable
        && (swap_eq_mode == EQ_CMA || swap_eq_mode == EQ_LMS);
    swap_set.offload = swap_set.run && i_loopctl[swap_index].carrier_track;
    swap_set.offload_shift = i_tune[swap_index].offload_shift;
    swap_set.wide = i_tune[swap_index].phase_wide;
    swap_set.narrow = i_tune[swap_index].phase_narrow;
    swap_set.track = i_tune[swap_index].carrier_trk;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_order_r   <= QAM16;
      slot_dfe_r     <= 1'b0;
      slot_eq_mode_r <= EQ_HOLD;
      last_eq_mode_r <= EQ_HOLD;
      slot_step_r    <= '0;
      slot_set_r     <= '0;
      last_set_r     <= '0;
    end else if (swap) begin
      slot_order_r <= i_mode[swap_index].order;
      slot_dfe_r <= i_mode[swap_index].dfe;
      slot_eq_mode_r <= swap_eq_mode;
      last_eq_mode_r <= slot_eq_mode_r;
      slot_step_r <= step_shift(
          i_mode[swap_index].order,
          swap_eq_mode,
          i_tune[swap_index].cma_step,
          i_tune[swap_index].lms_step
      );
      slot_set_r <= swap_set;
      last_set_r <= slot_set_r;
    end
  end

  // SYMBOL COMPLETION
  // A symbol completes with its on-time sample. Its sweep starts on the grid
  // after the odd beat of the pair, and since_on counts the samples written
  // after the on-time one so the sweep can still find it in the line.
  logic                         line_we;
  logic                         go;
  logic                         pend_r;
  epoch_t                       pend_epoch_r;
  chan_t                        pend_chan_r;
  logic                         pend_held_r;
  logic       [            1:0] since_on_r;
  logic       [            1:0] since_on_nxt;
  epoch_t                       go_epoch;
  logic       [     HOLD_W-1:0] hold_nxt;
  logic                         go_held;
  logic                         slot_first_r;  // no symbol of the slot has started yet
  logic       [     HOLD_W-1:0] pend_hold_r;
  logic       [     HOLD_W-1:0] go_hold;
  gain_step_e                   go_gain_step;
  logic       [    TRACK_W-1:0] go_track;
  logic       [  LMS_AGE_W-1:0] go_lms_age;
  trigger_e                     go_entry;
  logic                         go_trigger;
  logic                         go_up;
  logic       [SELF_HOLD_W-1:0] go_self_count;
  logic       [SELF_HOLD_W-1:0] go_self_hold;
  logic                         go_self;
  logic                         go_revert;
  logic                         go_revert_flag;
  logic                         go_keep_gain;
  logic                         go_cap;
  logic                         go_fb_keep;
  logic                         slot_fb_keep_r;

  assign line_we = beat_valid_r[2] && started_r && beat_tok_r[2].data_valid;
  assign go = beat_valid_r[2] && started_r && beat_tok_r[2].hdr.beat[0]
      && (pend_r || (beat_tok_r[2].data_valid && beat_tok_r[2].strobe))
      && !restarted(
      beat_tok_r[2].hdr.chan, i_restart
  );
  assign go_epoch = pend_r ? pend_epoch_r : beat_tok_r[2].hdr.epoch;

  // A level step holds the symbols whose span, or the upstream filters'
  // span behind it, holds a flagged sample.
  always_comb begin
    hold_nxt = work.hold_count;
    if (line_we) begin
      if (beat_tok_r[2].hold) begin
        hold_nxt = HOLD_W'(HOLD_SPAN);
      end else if (work.hold_count != '0) begin
        hold_nxt = work.hold_count - 1'b1;
      end
    end
  end

  assign go_hold = pend_r ? pend_hold_r : hold_nxt;

  // SELF-HOLD
  // The trigger of symbol n - 4 sits at n mod 4, restarts the count and
  // sets the direction.
  assign go_entry = work.level_trigger[work.count[LEVEL_RING_W-1:0]];
  assign go_trigger = go_entry != TRIGGER_NONE;
  assign go_up = go_trigger ? go_entry == TRIGGER_HIGHER : work.self_up;
  assign go_self_count = go_trigger ? SELF_HOLD_W'(SELF_HOLD) : work.self_hold;
  assign go_self = go_self_count != '0;
  assign go_self_hold = go_self ? go_self_count - 1'b1 : '0;
  assign go_held = go_self || (pend_r ? pend_held_r : (hold_nxt != '0));

  // REVERT OF A SELF-RESTORE
  // The first self-hold with no restore period open keeps the gain before
  // it, and the period stays open through every later self-hold, flagged
  // hold and its tracking. The first flagged symbol after a self-restore
  // starts from the kept gain again, since the inner error misleads the
  // self-restore beyond about -1.9 dB, and later flagged holds of the
  // period keep their own restores. Outside LMS no track or leak step hands
  // the self-restore over, so there the first symbol that is not self-held
  // also reverts and closes the period.
  logic go_fallback;
  logic go_self_moved;

  assign go_fallback = !slot_lms && !go_self;

  always_comb begin
    go_revert = work.revert && ((go_hold != '0 && work.self_moved) || go_fallback);
    go_revert_flag = work.revert && !go_fallback;
    if (work.track == '0 && go_hold == '0 && !go_self) begin
      go_revert_flag = 1'b0;
    end
    go_keep_gain = !work.revert && go_self_count == SELF_HOLD_W'(SELF_HOLD) && go_hold == '0
        && slot_lms;
    if (go_keep_gain) begin
      go_revert_flag = 1'b1;
    end
    go_self_moved = go_revert_flag && ((work.self_moved && !go_revert)
        || (go_self && go_hold == '0 && slot_lms));
  end

  // The figure is capped at the first self-held symbol and, in LMS, at the
  // first symbol of a flagged hold.
  assign go_cap = go_self_count == SELF_HOLD_W'(SELF_HOLD)
      || (slot_lms && go_hold == HOLD_W'(HOLD_SPAN));

  // PHASE DETECTOR HAND-OVER
  // After constant modulus the phase loop keeps its pre-LMS detector and
  // narrow gear for the first 2^LMS_AGE_W - 1 symbols of LMS. Taking the
  // decision-directed detector at once, while the decisions at the entry
  // figure are still often wrong, lost the equalizer again in about a third
  // of the acquisitions. The count starts full, so a channel that software
  // starts in LMS hands over at once.
  // A channel that has handed over keeps the decision-directed detector
  // through a short constant-modulus spell, such as the fallback after a
  // frame-lock fall, while the count stepped down by SPELL_STEP a symbol
  // lasts and each slot starts from a figure below HANDOVER_KEEP. At
  // 256-QAM the fourth power jitters by several degrees, and LMS on its
  // decisions can settle on a turned constellation.
  logic go_phase_dd;
  logic go_handed;
  logic keep_figure;

  assign keep_figure = !slot_first_r || work.avg[AVG_W-1:AVG_SHIFT] < POWER_W'(HANDOVER_KEEP);

  always_comb begin
    go_phase_dd = 1'b0;
    go_handed   = work.handed;
    go_lms_age  = work.lms_age;
    if (slot_lms) begin
      go_phase_dd = work.handed || work.lms_age == '1;
      go_handed   = go_phase_dd;
      go_lms_age  = go_phase_dd ? '1 : work.lms_age + 1'b1;
    end else if (slot_eq_mode_r == EQ_CMA) begin
      go_phase_dd = work.handed && work.lms_age >= LMS_AGE_W'(SPELL_STEP) && keep_figure;
      go_handed   = go_phase_dd;
      go_lms_age  = go_phase_dd ? work.lms_age - LMS_AGE_W'(SPELL_STEP) : '0;
    end
  end

  // FEEDBACK THROUGH A FALLBACK
  // In constant modulus the feedback taps stay in use, frozen, while the
  // gear that the channel's previous slot left is narrow. Cleared taps hand
  // a strong post-echo back to constant modulus, which at 256-QAM leaves no
  // decision structure for LMS to start from after a noise burst.
  assign go_fb_keep = slot_eq_mode_r == EQ_CMA
      && (slot_first_r ? work.phase.narrow : slot_fb_keep_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_fb_keep_r <= 1'b0;
    end else if (go && slot_first_r) begin
      slot_fb_keep_r <= work.phase.narrow;
    end
  end

  // SLICER GAIN STEP
  // In LMS the last RESTORE_SAMPLES of a hold, or a self-hold, restore the
  // amplitude from the inner decisions, and the symbols after them track it
  // for 2^TRACK_W - 1 symbols before the leak alone runs.
  always_comb begin
    go_gain_step = GAIN_NONE;
    go_track = work.track;
    if (go_revert && !slot_lms) begin
      go_track = '0;
    end
    if (slot_lms) begin
      if (go_hold == '0 && go_self) begin
        go_gain_step = (go_self_count > SELF_HOLD_W'(SELF_HOLD / 2)) ? GAIN_FAST : GAIN_SLOW;
        go_track = '1;
      end else if (go_hold == '0) begin
        go_gain_step = (work.track != '0) ? GAIN_TRACK : GAIN_LEAK;
        if (work.track != '0) begin
          go_track = work.track - 1'b1;
        end
      end else if (go_hold <= HOLD_W'(RESTORE_SAMPLES)) begin
        go_gain_step = (go_hold > HOLD_W'(RESTORE_SAMPLES / 2)) ? GAIN_FAST : GAIN_SLOW;
        go_track = '1;
      end
    end
  end

  always_comb begin
    since_on_nxt = since_on_r;
    if (line_we) begin
      if (beat_tok_r[2].strobe) begin
        since_on_nxt = '0;
      end else if (since_on_r != 2'(MAX_OFFSET)) begin
        since_on_nxt = since_on_r + 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r       <= 1'b0;
      since_on_r   <= '0;
      slot_first_r <= 1'b0;
    end else begin
      since_on_r <= since_on_nxt;
      if (beat_valid_r[2]) begin
        pend_r <= started_r && !beat_tok_r[2].hdr.beat[0] && beat_tok_r[2].data_valid && beat_tok_r[2].strobe
            && !restarted(beat_tok_r[2].hdr.chan, i_restart);
      end else if (restarted(pend_chan_r, i_restart)) begin
        pend_r <= 1'b0;
      end
      if (swap) begin
        slot_first_r <= 1'b1;
      end else if (go) begin
        slot_first_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r[2]) begin
      pend_epoch_r <= beat_tok_r[2].hdr.epoch;
      pend_chan_r  <= beat_tok_r[2].hdr.chan;
      pend_held_r  <= hold_nxt != '0;
      pend_hold_r  <= hold_nxt;
    end
  end

  // SWEEP READS
  logic      [COUNT_W-1:0] go_count;
  logic                    go_err_current;
  logic                    sweep_active_r;
  logic      [        2:0] sweep_phase_r;
  logic                    sweep_half_r;
  logic      [        1:0] sweep_type_r;
  logic                    sweep_retired_r;  // a swap since the sweep started
  sym_desc_t               sweep_desc_r;
  err_t                    sweep_err_r;
  logic      [        1:0] sweep_offset_r;

  // A sweep starts inside its own slot, so its channel is always the working one.
  assign go_count = work.count;

  // An error stored in another mode than the slot's is not applied. This
  // skips the first four updates after a switch, in either direction.
  assign go_err_current = work.err_mode[go_count[ERR_RING_W-1:0]] == slot_eq_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r  <= 1'b0;
      sweep_phase_r   <= '0;
      sweep_half_r    <= 1'b0;
      sweep_type_r    <= '0;
      sweep_retired_r <= 1'b0;
      sweep_offset_r  <= '0;
    end else if (go) begin
      sweep_active_r  <= 1'b1;
      sweep_phase_r   <= '0;
      sweep_half_r    <= 1'b0;
      sweep_type_r    <= '0;
      sweep_retired_r <= 1'b0;
      sweep_offset_r  <= since_on_nxt;
    end else if (sweep_active_r) begin
      sweep_phase_r   <= sweep_phase_r + 3'd1;
      sweep_half_r    <= sweep_half_r || (sweep_type_r == 2'd2);
      sweep_type_r    <= (sweep_type_r == 2'd2) ? 2'd0 : sweep_type_r + 2'd1;
      sweep_retired_r <= sweep_retired_r || swap;
      if (sweep_phase_r == 3'd5) begin
        sweep_active_r <= 1'b0;
      end
      if (line_we && beat_tok_r[2].hdr.chan == sweep_desc_r.chan && sweep_offset_r != 2'(MAX_OFFSET)) begin
        sweep_offset_r <= sweep_offset_r + 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (go) begin
      sweep_desc_r.chan      <= beat_tok_r[2].hdr.chan;
      sweep_desc_r.epoch     <= go_epoch;
      sweep_desc_r.order     <= slot_order_r;
      sweep_desc_r.dfe       <= slot_dfe_r;
      sweep_desc_r.eq_mode   <= slot_eq_mode_r;
      sweep_desc_r.step      <= slot_step_r;
      sweep_desc_r.count     <= go_count;
      sweep_desc_r.held      <= go_held;
      sweep_desc_r.gain_step <= go_gain_step;
      sweep_desc_r.revert    <= go_revert;
      sweep_desc_r.keep_gain <= go_keep_gain;
      sweep_desc_r.bound     <= go_hold == '0 && go_self;
      sweep_desc_r.raise     <= go_hold == '0 && go_self && go_up;
      sweep_desc_r.cap       <= go_cap;
      sweep_desc_r.phase_dd  <= go_phase_dd;
      sweep_desc_r.fb_keep   <= go_fb_keep;
      sweep_desc_r.first     <= slot_first_r;
      sweep_err_r            <= go_err_current ? work.err_ff[go_count[ERR_RING_W-1:0]] : '0;
    end
  end

  // LANE OPERANDS
  tap_t  [NUM_TAPS-1:0] read_taps;
  cplx_t [LINE_LEN-1:0] read_line;
  cplx_t [   LANES-1:0] lane_fx;
  coef_t [   LANES-1:0] lane_fw_re;
  coef_t [   LANES-1:0] lane_fw_im;
  cplx_t [   LANES-1:0] lane_ux;

  assign read_taps = sweep_retired_r ? retired.taps : work.taps;
  assign read_line = sweep_retired_r ? retired.line : work.line;

  always_comb begin : lane_operands
    int tap;
    for (int lane = 0; lane < LANES; lane++) begin
      tap = sweep_half_r ? lane + HALF_TAPS : lane;
      lane_fw_re[lane] = coef_t'(read_taps[tap].re >>> COEF_SHIFT);
      lane_fw_im[lane] = coef_t'(read_taps[tap].im >>> COEF_SHIFT);
      case (sweep_offset_r)
        2'd0: begin
          lane_fx[lane] = read_line[tap];
          lane_ux[lane] = read_line[tap+2*LMS_DELAY];
        end
        2'd1: begin
          lane_fx[lane] = read_line[tap+1];
          lane_ux[lane] = read_line[tap+1+2*LMS_DELAY];
        end
        default: begin
          lane_fx[lane] = read_line[tap+MAX_OFFSET];
          lane_ux[lane] = read_line[tap+MAX_OFFSET+2*LMS_DELAY];
        end
      endcase
    end
  end

  // LANES
  logic               tree_valid;
  tree_t              tree;
  logic               delta_valid;
  delta_t [LANES-1:0] delta;

  dh_eq_lanes u_lanes (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (sweep_active_r),
      .i_type       (sweep_type_r),
      .i_fx         (lane_fx),
      .i_fw_re      (lane_fw_re),
      .i_fw_im      (lane_fw_im),
      .i_ux         (lane_ux),
      .i_err        (sweep_err_r),
      .o_tree_valid (tree_valid),
      .o_tree       (tree),
      .o_delta_valid(delta_valid),
      .o_delta      (delta)
  );

  // SYMBOL PIPELINE
  // stage_valid_r[k] is set in cycle k of the symbol's sweep.
  logic      [PIPE_LAST:1] stage_valid_r;
  logic      [PIPE_LAST:1] stage_retired_r;
  logic      [PIPE_LAST:1] stage_stale_r;  // cancelled by a restart of its channel
  logic                    sweep_stale_r;
  logic      [PIPE_LAST:1] stage_live;
  sym_desc_t               stage_desc_r                                            [1:PIPE_LAST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[PIPE_LAST-1:1], sweep_active_r && (sweep_phase_r == 3'd0)};
    end
  end

  always_comb begin
    for (int stage = 1; stage <= PIPE_LAST; stage++) begin
      stage_live[stage] = !stage_stale_r[stage] && !restarted(stage_desc_r[stage].chan, i_restart);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_stale_r <= 1'b0;
      stage_stale_r <= '0;
    end else begin
      sweep_stale_r <= go ? 1'b0 : sweep_stale_r || restarted(sweep_desc_r.chan, i_restart);
      stage_stale_r <= {
        ~stage_live[PIPE_LAST-1:1], sweep_stale_r || restarted(sweep_desc_r.chan, i_restart)
      };
    end
  end

  always_ff @(posedge i_clk) begin
    stage_retired_r <= {stage_retired_r[PIPE_LAST-1:1], sweep_retired_r} | {PIPE_LAST{swap}};
    stage_desc_r[1] <= sweep_desc_r;
    for (int stage = 2; stage <= PIPE_LAST; stage++) begin
      stage_desc_r[stage] <= stage_desc_r[stage-1];
    end
  end

  // CONTEXT VIEWS OF THE LATER STAGES
  // Stages TAP_STAGE and FB_OLD_STAGE are three cycles apart and never hold
  // symbols at once, so they share one view of the context.
  logic                         late_valid;
  logic                         late_retired;
  // Behind the lanes a symbol needs its mode, step, count and feedback flag.
  /* verilator lint_off UNUSEDSIGNAL */
  sym_desc_t                    late_desc;
  sym_desc_t                    new_desc;
  sym_desc_t                    err_desc;
  sym_desc_t                    phase_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  tap_t         [ NUM_TAPS-1:0] late_taps;
  tap_t         [  FB_TAPS-1:1] late_fb_taps;
  level_t       [ DEC_RING-1:0] late_dec;
  logic                         new_retired;
  tap_t                         new_fb_tap;
  tap_t         [  FB_TAPS-1:0] write_fb_taps;
  level_t       [ DEC_RING-1:0] new_dec_ring;
  eq_mode_e     [LMS_DELAY-1:0] new_err_mode;
  err_t         [LMS_DELAY-1:0] new_err_rot;
  phase_state_t [          3:0] state_views;  // cycles 18 to 21

  assign late_valid = stage_valid_r[TAP_STAGE] || stage_valid_r[FB_OLD_STAGE];
  assign late_desc = stage_valid_r[FB_OLD_STAGE] ? stage_desc_r[FB_OLD_STAGE] :
      stage_desc_r[TAP_STAGE];
  assign late_retired = stage_valid_r[FB_OLD_STAGE] ? stage_retired_r[FB_OLD_STAGE] :
      stage_retired_r[TAP_STAGE];
  assign late_taps = late_retired ? retired.taps : work.taps;
  assign late_fb_taps = late_retired ? retired.fb_taps[FB_TAPS-1:1] : work.fb_taps[FB_TAPS-1:1];
  assign late_dec = late_retired ? retired.dec : work.dec;
  assign new_retired = stage_retired_r[FB_NEW_STAGE];
  assign new_fb_tap = new_retired ? retired.fb_taps[0] : work.fb_taps[0];
  assign write_fb_taps = stage_retired_r[FB_WRITE_STAGE] ? retired.fb_taps : work.fb_taps;
  assign new_dec_ring = new_retired ? retired.dec : work.dec;
  assign new_err_mode = new_retired ? retired.err_mode : work.err_mode;
  assign new_err_rot = new_retired ? retired.err_rot : work.err_rot;
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      state_views[k] = stage_retired_r[STATE_STAGE+k] ? retired.phase : work.phase;
    end
  end

  // FEEDBACK SECTION
  // Feedback is active in LMS, and in constant modulus while it is kept, when
  // only LMS errors update it. The newest decision's term is added last so
  // the decision of one symbol reaches the next one in six cycles.
  logic                     old_fb_on;
  level_t  [   FB_TAPS-1:1] old_dec;
  logic                     new_fb_on;
  level_t                   new_dec;
  logic                     fb_update_valid;
  logic                     fb_update_clear;
  logic                     fb_update_current;
  level_t  [   FB_TAPS-1:0] fb_update_dec;
  err_t                     fb_update_err;
  fb_sum_t                  fb_sum;
  logic                     fb_write_valid;
  tap_t    [   FB_TAPS-1:0] fb_write_taps;
  logic    [ERR_RING_W-1:0] new_err_index;

  assign old_fb_on = late_desc.dfe && (late_desc.eq_mode == EQ_LMS || late_desc.fb_keep);
  assign new_desc = stage_desc_r[FB_NEW_STAGE];
  assign new_fb_on = new_desc.dfe && (new_desc.eq_mode == EQ_LMS || new_desc.fb_keep);
  assign new_err_index = new_desc.count[ERR_RING_W-1:0];

  always_comb begin
    for (int k = 1; k < FB_TAPS; k++) begin
      old_dec[k] = old_fb_on ? late_dec[COUNT_W'(late_desc.count-COUNT_W'(k+1))] : '0;
    end
    new_dec = new_fb_on ? new_dec_ring[COUNT_W'(new_desc.count-1'b1)] : '0;
    for (int k = 0; k < FB_TAPS; k++) begin
      fb_update_dec[k] = new_dec_ring[COUNT_W'(new_desc.count-COUNT_W'(LMS_DELAY+k+1))];
    end
  end

  // The error of symbol n - 4 is overwritten by that of symbol n only at
  // ERR_STAGE, so it is still in the ring here.
  assign fb_update_current = new_err_mode[new_err_index] == new_desc.eq_mode && new_desc.eq_mode == EQ_LMS;
  assign fb_update_err = fb_update_current ? new_err_rot[new_err_index] : '0;
  assign fb_update_valid = stage_valid_r[FB_NEW_STAGE]
      && (new_desc.eq_mode == EQ_CMA || new_desc.eq_mode == EQ_LMS);
  assign fb_update_clear = !new_fb_on;

  dh_eq_feedback u_feedback (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_old_valid   (stage_valid_r[FB_OLD_STAGE]),
      .i_old_taps    (late_fb_taps),
      .i_old_dec     (old_dec),
      .i_new_valid   (stage_valid_r[FB_NEW_STAGE]),
      .i_new_tap     (new_fb_tap),
      .i_new_dec     (new_dec),
      .o_fb          (fb_sum),
      .i_update_valid(fb_update_valid),
      .i_update_clear(fb_update_clear),
      .i_update_taps (write_fb_taps),
      .i_update_dec  (fb_update_dec),
      .i_update_err  (fb_update_err),
      .i_update_step (new_desc.step),
      .o_update_valid(fb_write_valid),
      .o_update_taps (fb_write_taps)
  );

  // ROTATOR
  // Symbol n is rotated by the index that the loop update of symbol n - 3
  // stored, at (n + 1) mod 4, and scaled by the slicer gain that the same
  // symbol left. Both are read with the last lane sum.
  index_t                    back_index;
  logic                      z_valid;
  cplx_t                     z;
  logic                      rot_valid;
  err_t                      rot_err;
  logic                      ff_err_valid;
  err_t                      ff_err;

  index_t                    rotator_index;
  logic   [GAIN_APPLY_W-1:0] rotator_gain;
  logic                      sum_retired;
  logic   [     COUNT_W-1:0] sum_count;

  assign sum_retired = stage_retired_r[SUM_STAGE];
  assign sum_count = stage_desc_r[SUM_STAGE].count;
  assign rotator_index = sum_retired ? retired.phase_index[RING_W'(sum_count + 1'b1)] :
      work.phase_index[RING_W'(sum_count + 1'b1)];
  assign rotator_gain = GAIN_APPLY_W'((sum_retired ? retired.gain[RING_W'(sum_count + 1'b1)] :
      work.gain[RING_W'(sum_count + 1'b1)]) >> GAIN_APPLY_SHIFT);

  // Entry (n + 1) mod 4 is written again only by the update of symbol n + 1.
  assign back_index = stage_retired_r[STATE_STAGE] ?
      retired.phase_index[RING_W'(stage_desc_r[STATE_STAGE].count + 1'b1)] :
      work.phase_index[RING_W'(stage_desc_r[STATE_STAGE].count + 1'b1)];

  dh_eq_rotator u_rotator (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tree            (tree),
      .i_sum_valid       (stage_valid_r[SUM_STAGE]),
      .i_index_valid     (stage_valid_r[SUM_STAGE]),
      .i_index           (rotator_index),
      .i_gain            (rotator_gain),
      .i_fb              (fb_sum),
      .o_z_valid         (z_valid),
      .o_z               (z),
      .i_back_index_valid(stage_valid_r[STATE_STAGE]),
      .i_back_index      (back_index),
      .i_err_valid       (rot_valid),
      .i_err             (rot_err),
      .o_err_valid       (ff_err_valid),
      .o_err             (ff_err)
  );

  // SLICER
  logic                          dec_valid;
  dec_t                          dec;
  logic        [    COUNT_W-1:0] dec_count;
  logic                          loop_valid;
  logic signed [ LOOP_ERR_W-1:0] loop_err;
  logic signed [   LOOP_ERR_W:0] loop_lock;
  quad_t                         loop_quad;
  logic                          err_valid;
  err_t                          err;
  logic        [    POWER_W-1:0] err_power;
  logic signed [ LOOP_ERR_W-1:0] ring_err;
  logic signed [   LOOP_ERR_W:0] ring_lock;
  quad_t                         ring_quad;
  logic        [  RING_Q2_W-1:0] loop_q2;
  // The fraction of the mean is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [RING_MEAN_W-1:0] ring_mean_read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ RING_REF_W-1:0] ring_mean;

  // The mean of the symbol's parity was last written by symbol n - 2, whose
  // loop state write lands before this read.
  assign ring_mean_read = stage_retired_r[DEC_STAGE] ?
      retired.phase.ring_mean[stage_desc_r[DEC_STAGE].count[0]] :
      work.phase.ring_mean[stage_desc_r[DEC_STAGE].count[0]];
  assign ring_mean = ring_mean_read[RING_MEAN_W-1:RING_MEAN_SHIFT];

  logic signed [TURN_IN_W-1:0] dec_turn;

  dh_eq_slicer u_slicer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_z_valid   (z_valid),
      .i_z         (z),
      .i_desc      (stage_desc_r[Z_STAGE]),
      .i_ring_mean (ring_mean),
      .o_dec_valid (dec_valid),
      .o_dec       (dec),
      .o_dec_count (dec_count),
      .o_loop_valid(loop_valid),
      .o_loop_err  (loop_err),
      .o_loop_lock (loop_lock),
      .o_loop_quad (loop_quad),
      .o_ring_err  (ring_err),
      .o_ring_lock (ring_lock),
      .o_ring_quad (ring_quad),
      .o_loop_q2   (loop_q2),
      .o_turn      (dec_turn),
      .o_rot_valid (rot_valid),
      .o_rot_err   (rot_err),
      .o_err_valid (err_valid),
      .o_err       (err),
      .o_err_power (err_power)
  );

  assign o_dec_valid = dec_valid;
  assign o_dec = dec;

  // SLICER GAIN UPDATE
  // The gain that symbol n - 1 left is read in stage GAIN_READ_STAGE, after
  // its own write in stage ERR_STAGE of its sweep.
  localparam int GAIN_READ_STAGE = 18;

  logic                             gain_valid;
  slicer_gain_t                     gain_new;
  logic signed  [  INNER_SUM_W-1:0] inner_sum;
  logic signed  [  TURN_PART_W-1:0] turn_corr;
  slicer_gain_t                     gain_before;
  logic         [      COUNT_W-1:0] gain_count;

  // The revert symbol starts from the gain kept before the self-restore.
  logic         [GAIN_BEFORE_W-1:0] gain_kept;

  assign gain_count = stage_desc_r[GAIN_READ_STAGE].count;
  assign gain_kept  = stage_retired_r[GAIN_READ_STAGE] ? retired.gain_before : work.gain_before;
  always_comb begin
    if (stage_desc_r[GAIN_READ_STAGE].revert) begin
      gain_before = {1'b0, gain_kept, GAIN_BEFORE_SHIFT'(0)};
    end else if (stage_retired_r[GAIN_READ_STAGE]) begin
      gain_before = retired.gain[RING_W'(gain_count-1'b1)];
    end else begin
      gain_before = work.gain[RING_W'(gain_count-1'b1)];
    end
  end

  dh_eq_gain u_gain (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dec_valid(dec_valid),
      .i_level    ('{re: dec.re, im: dec.im}),
      .i_slicer_in(dec.slicer_in),
      .i_order    (stage_desc_r[DEC_STAGE].order),
      .i_step     (stage_desc_r[DEC_STAGE].gain_step),
      .i_bound    (stage_desc_r[DEC_STAGE].bound),
      .i_raise    (stage_desc_r[DEC_STAGE].raise),
      .i_turn_corr(turn_corr),
      .i_gain     (gain_before),
      .o_sum      (inner_sum),
      .o_valid    (gain_valid),
      .o_gain     (gain_new)
  );

  // LEVEL DETECTOR
  logic                           level_valid;
  logic signed [ LEVEL_SUM_W-1:0] level_sum;
  logic signed [ LEVEL_SUM_W-1:0] outer_sum;
  logic        [ NOISE_SUM_W-1:0] noise_sum;
  trigger_e                       level_fire;
  logic signed [ LEVEL_SUM_W-1:0] level_before;
  logic signed [ LEVEL_SUM_W-1:0] outer_before;
  logic        [ NOISE_SUM_W-1:0] noise_before;
  logic        [SPREAD_SUM_W-1:0] spread_sum;
  logic signed [   LEVEL_Q_W-1:0] spread_last;
  logic        [SPREAD_SUM_W-1:0] spread_before;
  logic signed [   LEVEL_Q_W-1:0] spread_last_before;
  logic signed [  TURN_SUM_W-1:0] turn_sum;
  logic signed [  TURN_SUM_W-1:0] turn_before;
  // The detector needs the order, the hand-over and the hold of a symbol.
  /* verilator lint_off UNUSEDSIGNAL */
  sym_desc_t                      level_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign level_desc = stage_desc_r[LEVEL_STAGE];
  assign level_before = stage_retired_r[LEVEL_STAGE] ? retired.level_sum : work.level_sum;
  assign outer_before = stage_retired_r[LEVEL_STAGE] ? retired.outer_sum : work.outer_sum;
  assign noise_before = stage_retired_r[LEVEL_STAGE] ? retired.noise_sum : work.noise_sum;
  assign spread_before = stage_retired_r[LEVEL_STAGE] ? retired.spread_sum : work.spread_sum;
  assign spread_last_before = stage_retired_r[LEVEL_STAGE] ? retired.spread_last : work.spread_last;
  assign turn_before = stage_retired_r[TURN_STAGE] ? retired.turn_sum : work.turn_sum;

  dh_eq_level u_level (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dec_level  ('{re: dec.re, im: dec.im}),
      .i_slicer_in  (dec.slicer_in),
      .i_dec_order  (stage_desc_r[DEC_STAGE].order),
      .i_turn       (dec_turn),
      .i_turn_sum   (turn_before),
      .i_valid      (stage_valid_r[LEVEL_STAGE]),
      .i_order      (level_desc.order),
      .i_run        (level_desc.phase_dd && level_desc.eq_mode == EQ_LMS && !level_desc.held),
      .i_hold       (level_desc.held && !level_desc.bound),
      .i_sum        (inner_sum),
      .i_level_sum  (level_before),
      .i_outer_sum  (outer_before),
      .i_noise_sum  (noise_before),
      .i_spread_sum (spread_before),
      .i_spread_last(spread_last_before),
      .o_valid      (level_valid),
      .o_level_sum  (level_sum),
      .o_outer_sum  (outer_sum),
      .o_noise_sum  (noise_sum),
      .o_spread_sum (spread_sum),
      .o_spread_last(spread_last),
      .o_turn_sum   (turn_sum),
      .o_trigger    (level_fire),
      .o_turn_corr  (turn_corr)
  );

  // LOOP ERROR MEAN
  // A symbol in a level step's hold span with the decision-directed detector
  // feeds the loop E_m / 2^8, the mean error of the symbols before it,
  // instead of zero. On a carrier ramp the tracking rests on a steady error,
  // and a loop left without it for the length of a hold falls behind by more
  // than the outer levels allow. A self-held symbol feeds zero, because a
  // noise burst self-holds too and E_m is then noise.
  // E_m is read in stage LOOP_STAGE, after the write of the symbol before.
  logic signed [LOOP_MEAN_W-1:0] loop_mean_before;
  logic signed [LOOP_MEAN_W-1:0] loop_mean_r      [LOOP_STAGE+1:ERR_STAGE];
  logic signed [ LOOP_ERR_W-1:0] loop_err_taken;
  logic                          loop_held;
  logic                          loop_dd;
  logic                          loop_fed;

  assign loop_mean_before = stage_retired_r[LOOP_STAGE] ? retired.loop_mean : work.loop_mean;
  assign loop_held = stage_desc_r[LOOP_STAGE].held;
  assign loop_dd = stage_desc_r[LOOP_STAGE].phase_dd;
  assign loop_fed = loop_held && loop_dd && !stage_desc_r[LOOP_STAGE].bound;
  assign loop_err_taken = loop_fed ? LOOP_ERR_W'(loop_mean_before >>> LOOP_MEAN_SHIFT) : loop_err;

  always_ff @(posedge i_clk) begin
    if (loop_dd && !loop_held) begin
      loop_mean_r[LOOP_STAGE+1] <= loop_mean_before + LOOP_MEAN_W'(loop_err)
          - (loop_mean_before >>> LOOP_MEAN_SHIFT);
    end else begin
      loop_mean_r[LOOP_STAGE+1] <= loop_mean_before;
    end
    for (int stage = LOOP_STAGE + 2; stage <= ERR_STAGE; stage++) begin
      loop_mean_r[stage] <= loop_mean_r[stage-1];
    end
  end

  // PHASE LOOP
  phase_set_t   loop_set;
  logic         foff_valid;
  logic         phase_we;
  phase_state_t phase_state;
  index_t       phase_index;

  assign loop_set = stage_retired_r[LOOP_STAGE] ? last_set_r : slot_set_r;
  assign o_foff_valid = foff_valid && stage_live[POST_STAGE];

  dh_eq_phase u_phase (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (loop_valid),
      .i_err        (loop_err_taken),
      .i_lock       (loop_lock),
      .i_quad       (loop_quad),
      .i_ring_err   (ring_err),
      .i_ring_lock  (ring_lock),
      .i_ring_quad  (ring_quad),
      .i_q2         (loop_q2),
      .i_desc       (stage_desc_r[LOOP_STAGE]),
      .i_set        (loop_set),
      .i_state      (state_views),
      .o_foff_valid (foff_valid),
      .o_foff_chan  (o_foff_chan),
      .o_foff_epoch (o_foff_epoch),
      .o_foff       (o_foff),
      .o_write_valid(phase_we),
      .o_state      (phase_state),
      .o_index      (phase_index)
  );

  // TAP UPDATE
  // Delayed LMS: the sweep of symbol n adds mu * e(n-4) * conj(x(n-4)) to
  // every tap, rounded to nearest by the carry-in of the tap adder.
  logic             tap_we;
  logic             tap_half;
  logic [      4:0] step;
  tap_t [LANES-1:0] tap_new;

  assign tap_half = stage_valid_r[FB_OLD_STAGE];
  assign tap_we = late_valid && (late_desc.eq_mode == EQ_CMA || late_desc.eq_mode == EQ_LMS)
      && (stage_valid_r[FB_OLD_STAGE] ? stage_live[FB_OLD_STAGE] : stage_live[TAP_STAGE]);
  assign step = late_desc.step;

  always_comb begin : tap_adders
    int tap;
    logic signed [DELTA_W-1:0] half_re;
    logic signed [DELTA_W-1:0] half_im;
    for (int lane = 0; lane < LANES; lane++) begin
      tap = tap_half ? lane + HALF_TAPS : lane;
      half_re = delta[lane].re >>> (step - 5'd1);
      half_im = delta[lane].im >>> (step - 5'd1);
      tap_new[lane].re = sat_tap((DELTA_W + 1)'(late_taps[tap].re)
                                 + (DELTA_W + 1)'(half_re >>> 1) + (DELTA_W + 1)'(half_re[0]));
      tap_new[lane].im = sat_tap((DELTA_W + 1)'(late_taps[tap].im)
                                 + (DELTA_W + 1)'(half_im >>> 1) + (DELTA_W + 1)'(half_im[0]));
    end
  end

  // CONTEXT WRITES
  logic                         tap_in_work;
  logic                         fb_in_work;
  logic                         dec_in_work;
  logic                         err_in_work;
  logic                         phase_in_work;
  logic     [   ERR_RING_W-1:0] err_index;
  err_t     [    LMS_DELAY-1:0] err_rot_next;
  err_t     [    LMS_DELAY-1:0] err_ff_next;
  eq_mode_e [    LMS_DELAY-1:0] err_mode_next;
  logic                         held_next;
  logic     [        AVG_W-1:0] avg_next;
  trigger_e [  LEVEL_DELAY-1:0] trigger_next;
  logic     [GAIN_BEFORE_W-1:0] kept_next;

  assign err_desc = stage_desc_r[ERR_STAGE];
  assign phase_desc = stage_desc_r[PHASE_STAGE];
  assign tap_in_work = !late_retired;
  assign fb_in_work = !stage_retired_r[FB_WRITE_STAGE];
  assign dec_in_work = in_work(dec.chan, work_chan);
  assign err_in_work = !stage_retired_r[ERR_STAGE];
  assign phase_in_work = !stage_retired_r[PHASE_STAGE];
  assign err_index = err_desc.count[ERR_RING_W-1:0];

  // The first symbol of a slot restarts the held flag, later ones add to it.
  slicer_gain_t [PHASE_RING-1:0] gain_next;

  always_comb begin
    gain_next = err_in_work ? work.gain : retired.gain;
    gain_next[err_desc.count[RING_W-1:0]] = gain_new;
    err_rot_next = err_in_work ? work.err_rot : retired.err_rot;
    err_ff_next = err_in_work ? work.err_ff : retired.err_ff;
    err_mode_next = err_in_work ? work.err_mode : retired.err_mode;
    avg_next = err_in_work ? work.avg : retired.avg;
    held_next = err_desc.held || (!err_desc.first && (err_in_work ? work.held : retired.held));
    err_rot_next[err_index] = err;
    err_ff_next[err_index] = ff_err;
    err_mode_next[err_index] = err_desc.eq_mode;
    trigger_next = err_in_work ? work.level_trigger : retired.level_trigger;
    trigger_next[err_desc.count[LEVEL_RING_W-1:0]] = level_fire;
    kept_next = err_in_work ? work.gain_before : retired.gain_before;
    if (err_desc.keep_gain) begin
      kept_next = GAIN_BEFORE_W'(gain_next[RING_W'(err_desc.count-1'b1)] >> GAIN_BEFORE_SHIFT);
    end
    if (!err_desc.held) begin
      avg_next = average_step(avg_next, err_power);
    end else if (err_desc.cap && avg_next > AVG_W'(FIGURE_CAP)) begin
      avg_next = AVG_W'(FIGURE_CAP);
    end
  end

  always_comb begin : context_writes
    int                tap;
    logic [RING_W-1:0] phase_slot;
    tap = 0;
    phase_slot = phase_desc.count[RING_W-1:0];
    work_d = work;
    work_we = 1'b0;
    retired_d = retired;
    retired_we = 1'b0;

    // delay line and hold count
    if (line_we) begin
      work_d.line = {work.line[LINE_LEN-2:0], beat_tok_r[2].data};
      work_d.hold_count = hold_nxt;
      work_we = 1'b1;
    end

    // symbol count, gain tracking, hand-over, self-hold, its direction and revert flag
    if (go) begin
      work_d.count      = go_count + 1'b1;
      work_d.track      = go_track;
      work_d.lms_age    = go_lms_age;
      work_d.handed     = go_handed;
      work_d.self_hold  = go_self_hold;
      work_d.self_up    = go_up;
      work_d.revert     = go_revert_flag;
      work_d.self_moved = go_self_moved;
      work_we           = 1'b1;
    end

    // forward taps
    if (tap_we) begin
      for (int lane = 0; lane < LANES; lane++) begin
        tap = tap_half ? lane + HALF_TAPS : lane;
        if (tap_in_work) begin
          work_d.taps[tap] = tap_new[lane];
        end else begin
          retired_d.taps[tap] = tap_new[lane];
        end
      end
      work_we = work_we || tap_in_work;
      retired_we = retired_we || !tap_in_work;
    end

    // feedback taps
    if (fb_write_valid && stage_live[FB_WRITE_STAGE]) begin
      if (fb_in_work) begin
        work_d.fb_taps = fb_write_taps;
        work_we = 1'b1;
      end else begin
        retired_d.fb_taps = fb_write_taps;
        retired_we = 1'b1;
      end
    end

    // decision ring
    if (dec_valid && stage_live[DEC_STAGE]) begin
      if (dec_in_work) begin
        work_d.dec[dec_count] = {dec.re, dec.im};
        work_we = 1'b1;
      end else begin
        retired_d.dec[dec_count] = {dec.re, dec.im};
        retired_we = 1'b1;
      end
    end

    // errors, their mode, the held flag and the error power average
    if (err_valid && stage_live[ERR_STAGE]) begin
      if (err_in_work) begin
        work_d.err_rot = err_rot_next;
        work_d.err_ff = err_ff_next;
        work_d.err_mode = err_mode_next;
        work_d.held = held_next;
        work_d.avg = avg_next;
        work_d.gain = gain_next;
        work_d.level_sum = level_sum;
        work_d.outer_sum = outer_sum;
        work_d.noise_sum = noise_sum;
        work_d.spread_sum = spread_sum;
        work_d.spread_last = spread_last;
        work_d.turn_sum = turn_sum;
        work_d.loop_mean = loop_mean_r[ERR_STAGE];
        work_d.level_trigger = trigger_next;
        work_d.gain_before = kept_next;
        work_we = 1'b1;
      end else begin
        retired_d.err_rot = err_rot_next;
        retired_d.err_ff = err_ff_next;
        retired_d.err_mode = err_mode_next;
        retired_d.held = held_next;
        retired_d.avg = avg_next;
        retired_d.gain = gain_next;
        retired_d.level_sum = level_sum;
        retired_d.outer_sum = outer_sum;
        retired_d.noise_sum = noise_sum;
        retired_d.spread_sum = spread_sum;
        retired_d.spread_last = spread_last;
        retired_d.turn_sum = turn_sum;
        retired_d.loop_mean = loop_mean_r[ERR_STAGE];
        retired_d.level_trigger = trigger_next;
        retired_d.gain_before = kept_next;
        retired_we = 1'b1;
      end
    end

    // phase loop
    if (phase_we && stage_live[PHASE_STAGE]) begin
      if (phase_in_work) begin
        work_d.phase = phase_state;
        work_d.phase_index[phase_slot] = phase_index;
        work_we = 1'b1;
      end else begin
        retired_d.phase = phase_state;
        retired_d.phase_index[phase_slot] = phase_index;
        retired_we = 1'b1;
      end
    end
  end

  // LOCK DETECTOR
  dh_eq_lock #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_lock (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_swap          (swap),
      .i_swap_epoch    (beat_tok_r[1].hdr.epoch),
      .i_retired_open  (retired_open),
      .i_retired_chan  (retired_chan),
      .i_retired_power (retired.avg[AVG_W-1:AVG_SHIFT]),
      .i_retired_lms   (last_eq_mode_r == EQ_LMS),
      .i_retired_run   (last_set_r.run),
      .i_retired_narrow(retired.phase.narrow),
      .i_retired_trial (retired.phase.settle != '1),
      .i_retired_held  (retired.held),
      .i_mode          (i_mode),
      .i_tune          (i_tune),
      .o_lock_valid    (o_lock_valid),
      .o_lock          (o_lock)
  );

  // CARRIER VERDICT
  // The lock post reads the retired set two cycles before it leaves, so the
  // gear and the held flag are delayed to match: narrow past its trial is
  // good, wide is bad, and the trial or a slot with held symbols posts
  // neither.
  logic [1:0] verdict_narrow_r;
  logic [1:0] verdict_trial_r;
  logic [1:0] verdict_held_r;

  always_ff @(posedge i_clk) begin
    verdict_narrow_r <= {verdict_narrow_r[0], retired.phase.narrow};
    verdict_trial_r  <= {verdict_trial_r[0], retired.phase.settle != '1};
    verdict_held_r   <= {verdict_held_r[0], retired.held};
  end

  assign o_lock_carrier.chan  = o_lock.chan;
  assign o_lock_carrier.epoch = o_lock.epoch;
  assign o_lock_carrier.good  = verdict_narrow_r[1] && !verdict_trial_r[1] && !verdict_held_r[1];
  assign o_lock_carrier.bad   = !verdict_narrow_r[1] && !verdict_held_r[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Samples of a channel alternate between on-time and midpoint, which the
  // line offsets and the delayed regressor rely on. Checked within a slot.
  logic slot_seen_r;
  logic slot_last_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_seen_r <= 1'b0;
    end else if (beat_valid_r[2] && beat_tok_r[2].hdr.first) begin
      slot_seen_r <= line_we;
    end else if (line_we) begin
      slot_seen_r <= 1'b1;
    end
    if (line_we) begin
      slot_last_on_r <= beat_tok_r[2].strobe;
    end
  end

  strobe_alternates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_we && slot_seen_r && !beat_tok_r[2].hdr.first |-> beat_tok_r[2].strobe != slot_last_on_r);

  token_cadence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tok_valid |=> !i_tok_valid ##1 !i_tok_valid);

  line_in_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_we |-> beat_tok_r[2].hdr.chan == work_chan);

  read_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_active_r |-> sweep_retired_r == !in_work(
      sweep_desc_r.chan, work_chan
  ));

  late_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_valid |-> late_retired == !in_work(
      late_desc.chan, work_chan
  ));

  new_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[FB_NEW_STAGE] |-> stage_retired_r[FB_NEW_STAGE] == !in_work(
      new_desc.chan, work_chan
  ));

  state_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[STATE_STAGE] |-> stage_retired_r[STATE_STAGE] == !in_work(
      stage_desc_r[STATE_STAGE].chan, work_chan
  ));

  go_in_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go |-> beat_tok_r[2].hdr.chan == work_chan);

  retired_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retired_we |-> retired_open);

  tap_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tap_we && !tap_in_work |-> late_desc.chan == retired_chan);

  fb_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fb_write_valid |-> fb_in_work == in_work(
      stage_desc_r[FB_WRITE_STAGE].chan, work_chan
  ));

  // No constant-modulus error moves a kept feedback tap.
  fb_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fb_write_valid && stage_desc_r[FB_WRITE_STAGE].eq_mode == EQ_CMA
      && stage_desc_r[FB_WRITE_STAGE].fb_keep |-> fb_write_taps == write_fb_taps)
  else $error("dh_eq: constant-modulus update changed a kept feedback tap");

  dec_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_valid && !dec_in_work |-> dec.chan == retired_chan);

  err_target_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_valid |-> err_in_work == in_work(
      err_desc.chan, work_chan
  ));

  phase_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_we |-> phase_in_work == in_work(
      phase_desc.chan, work_chan
  ));

  gain_alignment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gain_valid == err_valid);

  level_alignment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_valid == err_valid);

  // A trigger lands before the sweep of the symbol LEVEL_DELAY later starts.
  level_trigger_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_valid && stage_live[ERR_STAGE] && err_in_work
      |-> COUNT_W'(work_d.count - err_desc.count) <= COUNT_W'(LEVEL_DELAY));

  stage_alignment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (z_valid == stage_valid_r[Z_STAGE]) && (loop_valid == stage_valid_r[LOOP_STAGE])
      && (err_valid == stage_valid_r[ERR_STAGE]) && (ff_err_valid == err_valid)
      && (phase_we == stage_valid_r[PHASE_STAGE])
      && (fb_write_valid == (stage_valid_r[FB_WRITE_STAGE]
      && stage_desc_r[FB_WRITE_STAGE].eq_mode inside {EQ_CMA, EQ_LMS})));

  sweep_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go |-> !sweep_active_r || sweep_phase_r == 3'd5);

  one_symbol_per_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r[2] && started_r && beat_tok_r[2].hdr.beat[0] && pend_r |-> !(beat_tok_r[2].data_valid && beat_tok_r[2].strobe));

  offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_active_r |-> sweep_offset_r <= 2'(MAX_OFFSET));

  delta_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delta_valid == late_valid);

  tree_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid_r[SUM_STAGE] |-> tree_valid);

`endif

endmodule
