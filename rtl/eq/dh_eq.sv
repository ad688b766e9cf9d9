// Fractionally spaced equalizer with decision feedback, slicer and tap adaptation.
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

    // CARRIER PHASE ERROR
    output logic               o_perr_valid,
    output chan_t              o_perr_chan,
    output epoch_t             o_perr_epoch,
    output logic signed [15:0] o_perr,

    // TUNING
    /* verilator lint_off UNUSEDSIGNAL */
    input tune_t [NUM_CHANNELS-1:0] i_tune,
    /* verilator lint_on UNUSEDSIGNAL */

    // LOCK DETECTOR
    output logic       o_lock_valid,
    output lock_post_t o_lock
);

  // PIPELINE STAGES
  // Counted in cycles from the first read of a sweep.
  localparam int HALF_STAGES = 3;  // cycles of one half of the taps
  localparam int TAP_STAGE = 5;  // first half of the taps written back
  localparam int FB_STAGE = 8;  // newest decision read
  localparam int SUM_STAGE = 9;
  localparam int ERR_STAGE = 17;  // error written to the context
  localparam int PIPE_LAST = SUM_STAGE;
  localparam int SWAP_STAGE = 1;  // context swap after the last sweep of a slot
  // One cycle more than the last write needs, as margin on the store's count.
  localparam int DRAIN_CYCLES = ERR_STAGE - SWAP_STAGE + 1;
  localparam int HALF_TAPS = NUM_TAPS / 2;

  function automatic cplx_t level_sample(level_t level);
    cplx_t sample;
    sample.re = SAMPLE_W'(level.re) <<< LEVEL_SHIFT;
    sample.im = SAMPLE_W'(level.im) <<< LEVEL_SHIFT;
    return sample;
  endfunction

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
  // slot reaches the retired set, from its third read on. Reads and tap
  // writes follow a flag of a swap since the sweep started, which saves the
  // channel compare on the widest selects, and assertions hold the two equal.
  function automatic logic in_work(chan_t chan, chan_t working);
    return chan == working;
  endfunction

  // SLOT SETTINGS
  qam_e                  slot_order_r;
  logic                  slot_dfe_r;
  eq_mode_e              slot_eq_mode_r;
  logic     [STEP_W-1:0] slot_step_r;
  logic     [  CH_W-1:0] swap_index;

  assign swap_index = beat_tok_r[1].hdr.chan[CH_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_order_r   <= QAM16;
      slot_dfe_r     <= 1'b0;
      slot_eq_mode_r <= EQ_HOLD;
      slot_step_r    <= '0;
    end else if (swap) begin
      slot_order_r <= i_mode[swap_index].order;
      slot_dfe_r <= i_mode[swap_index].dfe;
      slot_eq_mode_r <= i_loopctl[swap_index].eq_mode;
      slot_step_r <= step_shift(
          i_mode[swap_index].order,
          i_loopctl[swap_index].eq_mode,
          i_tune[swap_index].cma_step,
          i_tune[swap_index].lms_step
      );
    end
  end

  // SYMBOL COMPLETION
  // A symbol completes with its on-time sample. Its sweep starts on the grid
  // after the odd beat of the pair, and since_on counts the samples written
  // after the on-time one so the sweep can still find it in the line.
  logic         line_we;
  logic         go;
  logic         pend_r;
  epoch_t       pend_epoch_r;
  logic   [1:0] since_on_r;
  logic   [1:0] since_on_nxt;
  epoch_t       go_epoch;

  assign line_we = beat_valid_r[2] && started_r && beat_tok_r[2].data_valid;
  assign go = beat_valid_r[2] && started_r && beat_tok_r[2].hdr.beat[0]
      && (pend_r || (beat_tok_r[2].data_valid && beat_tok_r[2].strobe));
  assign go_epoch = pend_r ? pend_epoch_r : beat_tok_r[2].hdr.epoch;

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
      pend_r     <= 1'b0;
      since_on_r <= '0;
    end else begin
      since_on_r <= since_on_nxt;
      if (beat_valid_r[2]) begin
        pend_r <= started_r && !beat_tok_r[2].hdr.beat[0] && beat_tok_r[2].data_valid && beat_tok_r[2].strobe;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r[2]) begin
      pend_epoch_r <= beat_tok_r[2].hdr.epoch;
    end
  end

  // SWEEP READS
  logic      [  COUNT_W-1:0] go_count;
  err_t      [LMS_DELAY-1:0] go_err;
  logic                      go_err_current;
  logic                      sweep_active_r;
  logic      [          2:0] sweep_phase_r;
  logic                      sweep_half_r;
  logic      [          1:0] sweep_type_r;
  logic                      sweep_retired_r;  // a swap since the sweep started
  sym_desc_t                 sweep_desc_r;
  err_t                      sweep_err_r;
  logic      [          1:0] sweep_offset_r;
  logic                      sweep_fb_r;

  // A sweep starts inside its own slot, so its channel is always the working one.
  assign go_count = work.count;
  assign go_err = work.err;

  // An error stored in another mode than the slot's is not applied. This
  // skips the first four updates after a switch, in either direction.
  assign go_err_current = work.err_mode[go_count[1:0]] == slot_eq_mode_r;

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
      sweep_desc_r.chan    <= beat_tok_r[2].hdr.chan;
      sweep_desc_r.epoch   <= go_epoch;
      sweep_desc_r.order   <= slot_order_r;
      sweep_desc_r.dfe     <= slot_dfe_r;
      sweep_desc_r.eq_mode <= slot_eq_mode_r;
      sweep_desc_r.step    <= slot_step_r;
      sweep_desc_r.count   <= go_count;
      sweep_err_r          <= go_err_current ? go_err[go_count[1:0]] : '0;
      sweep_fb_r           <= slot_dfe_r && (slot_eq_mode_r == EQ_LMS);
    end
  end

  // LANE OPERANDS
  tap_t   [NUM_TAPS-1:0] read_taps;
  cplx_t  [LINE_LEN-1:0] read_line;
  level_t [DEC_RING-1:0] read_dec;
  logic                  read_half;
  logic   [         1:0] read_type;
  cplx_t  [   LANES-1:0] lane_fx;
  coef_t  [   LANES-1:0] lane_fw_re;
  coef_t  [   LANES-1:0] lane_fw_im;
  cplx_t  [   LANES-1:0] lane_ux;

  assign read_taps = sweep_retired_r ? retired.taps : work.taps;
  assign read_line = sweep_retired_r ? retired.line : work.line;
  assign read_dec  = sweep_retired_r ? retired.dec : work.dec;
  assign read_half = sweep_half_r;
  assign read_type = sweep_type_r;

  always_comb begin : lane_operands
    int tap;
    logic [COUNT_W-1:0] newer_index;
    logic [COUNT_W-1:0] older_index;
    for (int lane = 0; lane < LANES; lane++) begin
      tap = read_half ? lane + HALF_TAPS : lane;
      lane_fw_re[lane] = coef_t'(read_taps[tap].re >>> COEF_SHIFT);
      lane_fw_im[lane] = coef_t'(read_taps[tap].im >>> COEF_SHIFT);

      // Feedback taps take decisions scaled to samples. The newest decision
      // is left out here and added behind the lanes.
      newer_index = COUNT_W'(sweep_desc_r.count - COUNT_W'(1 + tap - FB_FIRST_TAP));
      older_index = COUNT_W'(sweep_desc_r.count - COUNT_W'(1 + LMS_DELAY + tap - FB_FIRST_TAP));
      if (sweep_desc_r.dfe && tap >= FB_FIRST_TAP) begin
        lane_fx[lane] = (sweep_fb_r && tap > FB_FIRST_TAP) ? level_sample(read_dec[newer_index]) :
            '0;
        lane_ux[lane] = sweep_fb_r ? level_sample(read_dec[older_index]) : '0;
      end else begin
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
      .i_type       (read_type),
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
  logic      [PIPE_LAST:1] stage_valid_r;
  logic      [PIPE_LAST:1] stage_retired_r;
  sym_desc_t               stage_desc_r    [1:PIPE_LAST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[PIPE_LAST-1:1], sweep_active_r && (sweep_phase_r == 3'd0)};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_retired_r <= {stage_retired_r[PIPE_LAST-1:1], sweep_retired_r} | {PIPE_LAST{swap}};
    stage_desc_r[1] <= sweep_desc_r;
    for (int stage = 2; stage <= PIPE_LAST; stage++) begin
      stage_desc_r[stage] <= stage_desc_r[stage-1];
    end
  end

  // NEWEST FEEDBACK TERM
  coef_t                    fb_tap_re_r;
  coef_t                    fb_tap_im_r;
  logic                     late_valid;
  logic                     late_retired;
  // The epoch of a symbol is not needed behind the lanes.
  /* verilator lint_off UNUSEDSIGNAL */
  sym_desc_t                late_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  tap_t      [NUM_TAPS-1:0] late_taps;
  level_t    [DEC_RING-1:0] late_dec;
  level_t                   fb_dec;

  always_ff @(posedge i_clk) begin
    if (sweep_active_r && sweep_phase_r == 3'(HALF_STAGES)) begin
      fb_tap_re_r <= coef_t'(read_taps[FB_FIRST_TAP].re >>> COEF_SHIFT);
      fb_tap_im_r <= coef_t'(read_taps[FB_FIRST_TAP].im >>> COEF_SHIFT);
    end
  end

  // Stages TAP_STAGE and FB_STAGE are three cycles apart and never hold
  // symbols at once, so they share one view of the context.
  assign late_valid = stage_valid_r[TAP_STAGE] || stage_valid_r[FB_STAGE];
  assign late_desc = stage_valid_r[FB_STAGE] ? stage_desc_r[FB_STAGE] : stage_desc_r[TAP_STAGE];
  assign late_retired = stage_valid_r[FB_STAGE] ? stage_retired_r[FB_STAGE] :
      stage_retired_r[TAP_STAGE];
  assign late_taps = late_retired ? retired.taps : work.taps;
  assign late_dec = late_retired ? retired.dec : work.dec;
  assign fb_dec = (late_desc.dfe && late_desc.eq_mode == EQ_LMS) ?
      late_dec[COUNT_W'(late_desc.count - 1'b1)] : '0;

  // SLICER
  logic                   dec_valid;
  dec_t                   dec;
  logic     [COUNT_W-1:0] dec_count;
  logic                   err_valid;
  chan_t                  err_chan;
  // Only the low bits index the four-entry error ring.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [COUNT_W-1:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */
  err_t                   err;
  eq_mode_e               err_mode;
  logic     [POWER_W-1:0] err_power;

  dh_eq_slicer u_slicer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_fb_valid  (stage_valid_r[FB_STAGE]),
      .i_fb_tap_re (fb_tap_re_r),
      .i_fb_tap_im (fb_tap_im_r),
      .i_fb_dec    (fb_dec),
      .i_tree      (tree),
      .i_sum_valid (stage_valid_r[SUM_STAGE]),
      .i_desc      (stage_desc_r[SUM_STAGE]),
      .o_dec_valid (dec_valid),
      .o_dec       (dec),
      .o_dec_count (dec_count),
      .o_perr_valid(o_perr_valid),
      .o_perr_chan (o_perr_chan),
      .o_perr_epoch(o_perr_epoch),
      .o_perr      (o_perr),
      .o_err_valid (err_valid),
      .o_err_chan  (err_chan),
      .o_err_count (err_count),
      .o_err_mode  (err_mode),
      .o_err       (err),
      .o_err_power (err_power)
  );

  assign o_dec_valid = dec_valid;
  assign o_dec = dec;

  // TAP UPDATE
  // Delayed LMS: the sweep of symbol n adds mu * e(n-4) * conj(x(n-4)) to
  // every tap, rounded to nearest by the carry-in of the tap adder.
  logic             tap_we;
  logic             tap_half;
  logic [      4:0] step;
  tap_t [LANES-1:0] tap_new;
  logic             fb_clear;

  assign tap_half = stage_valid_r[FB_STAGE];
  assign tap_we = late_valid && (late_desc.eq_mode == EQ_CMA || late_desc.eq_mode == EQ_LMS);
  assign step = late_desc.step;

  // Feedback taps are cleared in constant-modulus mode. The forward taps
  // adapt alone there, and stale feedback taps would cancel the same echo a
  // second time when decision-directed mode returns.
  assign fb_clear = tap_half && late_desc.dfe && late_desc.eq_mode == EQ_CMA;

  always_comb begin : tap_adders
    int tap;
    logic signed [DELTA_W-1:0] half_re;
    logic signed [DELTA_W-1:0] half_im;
    for (int lane = 0; lane < LANES; lane++) begin
      tap = tap_half ? lane + HALF_TAPS : lane;
      half_re = delta[lane].re >>> (step - 5'd1);
      half_im = delta[lane].im >>> (step - 5'd1);
      tap_new[lane].re = sat_tap((DELTA_W + 1)'(late_taps[tap].re) + (DELTA_W + 1)'(half_re >>> 1)
                                 + (DELTA_W + 1)'(half_re[0]));
      tap_new[lane].im = sat_tap((DELTA_W + 1)'(late_taps[tap].im) + (DELTA_W + 1)'(half_im >>> 1)
                                 + (DELTA_W + 1)'(half_im[0]));
    end
  end

  // CONTEXT WRITES
  logic tap_in_work;
  logic dec_in_work;
  logic err_in_work;

  assign tap_in_work = !late_retired;
  assign dec_in_work = in_work(dec.chan, work_chan);
  assign err_in_work = in_work(err_chan, work_chan);

  always_comb begin : context_writes
    int   tap;
    tap_t tap_value;
    tap = 0;
    tap_value = '0;
    work_d = work;
    work_we = 1'b0;
    retired_d = retired;
    retired_we = 1'b0;

    // delay line
    if (line_we) begin
      work_d.line = {work.line[LINE_LEN-2:0], beat_tok_r[2].data};
      work_we = 1'b1;
    end

    // symbol count
    if (go) begin
      work_d.count = go_count + 1'b1;
      work_we = 1'b1;
    end

    // taps
    if (tap_we) begin
      for (int lane = 0; lane < LANES; lane++) begin
        tap = tap_half ? lane + HALF_TAPS : lane;
        tap_value = (fb_clear && tap >= FB_FIRST_TAP) ? '0 : tap_new[lane];
        if (tap_in_work) begin
          work_d.taps[tap] = tap_value;
        end else begin
          retired_d.taps[tap] = tap_value;
        end
      end
      work_we = work_we || tap_in_work;
      retired_we = retired_we || !tap_in_work;
    end

    // decision ring
    if (dec_valid) begin
      if (dec_in_work) begin
        work_d.dec[dec_count] = {dec.re, dec.im};
        work_we = 1'b1;
      end else begin
        retired_d.dec[dec_count] = {dec.re, dec.im};
        retired_we = 1'b1;
      end
    end

    // error ring and error power average
    if (err_valid) begin
      if (err_in_work) begin
        work_d.err[err_count[1:0]] = err;
        work_d.err_mode[err_count[1:0]] = err_mode;
        work_d.avg = average_step(work.avg, err_power);
        work_we = 1'b1;
      end else begin
        retired_d.err[err_count[1:0]] = err;
        retired_d.err_mode[err_count[1:0]] = err_mode;
        retired_d.avg = average_step(retired.avg, err_power);
        retired_we = 1'b1;
      end
    end
  end

  // LOCK DETECTOR
  dh_eq_lock #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_lock (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_swap         (swap),
      .i_swap_epoch   (beat_tok_r[1].hdr.epoch),
      .i_retired_open (retired_open),
      .i_retired_chan (retired_chan),
      .i_retired_power(retired.avg[AVG_W-1:AVG_SHIFT]),
      .i_mode         (i_mode),
      .i_tune         (i_tune),
      .o_lock_valid   (o_lock_valid),
      .o_lock         (o_lock)
  );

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

  go_in_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go |-> beat_tok_r[2].hdr.chan == work_chan);

  retired_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retired_we |-> retired_open);

  tap_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tap_we && !tap_in_work |-> late_desc.chan == retired_chan);

  dec_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_valid && !dec_in_work |-> dec.chan == retired_chan);

  err_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_valid && !err_in_work |-> err_chan == retired_chan);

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
