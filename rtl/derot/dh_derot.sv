// Carrier NCO, carrier loop filter and derotator at T/2.
module dh_derot
  import dh_pkg::*;
  import dh_derot_pkg::*;
  import dh_derot_table_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     [NUM_CHANNELS-1:0] i_restart,
    input live_t    [NUM_CHANNELS-1:0] i_live,
    input loopctl_t [NUM_CHANNELS-1:0] i_loopctl,

    input logic i_tok_valid,
    input tok_t i_tok,

    output logic o_tok_valid,
    output tok_t o_tok,

    // CARRIER FREQUENCY MAILBOX
    input logic                     i_foff_valid,
    input chan_t                    i_foff_chan,
    input logic signed [FOFF_W-1:0] i_foff,

    // MODE AND TUNING
    /* verilator lint_off UNUSEDSIGNAL */
    input mode_t [NUM_CHANNELS-1:0] i_mode,
    input tune_t [NUM_CHANNELS-1:0] i_tune,
    /* verilator lint_on UNUSEDSIGNAL */

    // LOCK DETECTOR
    output logic       o_lock_valid,
    output lock_post_t o_lock
);

  localparam int LAT = 6;
  localparam int EDGE_STAGE = LAT;  // output sample enters the band-edge window
  localparam int END_STAGE = LAT + 9;  // slot's detector results reach the retired set
  localparam int DRAIN_CYCLES = END_STAGE - BEAT_CYCLES + 1;
  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam logic signed [OFFLOAD_W-1:0] OFFLOAD_MAX = (OFFLOAD_W'(1) <<< (OFFLOAD_W - 1)) - OFFLOAD_W'(1);
  localparam logic signed [OFFLOAD_W-1:0] OFFLOAD_MIN = -(OFFLOAD_W'(1) <<< (OFFLOAD_W - 1));
  localparam logic signed [FREQ_W:0] FREQ_MAX = ((FREQ_W + 1)'(1) <<< (FREQ_W - 1)) - (FREQ_W + 1)'(1);
  localparam logic signed [FREQ_W:0] FREQ_MIN = -((FREQ_W + 1)'(1) <<< (FREQ_W - 1));

  // CONTEXT STORE
  derot_ctx_t work;
  derot_ctx_t work_d;
  logic       work_we;
  logic       retired_open;
  chan_t      work_chan;
  chan_t      retired_chan;
  derot_ctx_t retired;
  derot_ctx_t retired_d;
  logic       retired_we;
  logic       swap;
  chan_t      swap_chan;

  assign swap      = i_tok_valid && i_tok.hdr.first;
  assign swap_chan = i_tok.hdr.chan;

  dh_ctx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (CTX_W),
      .WORD_W      (CTX_WORD_W),
      .DRAIN_CYCLES(DRAIN_CYCLES),
      .RESET_CTX   ('0),
      .MACRO       (CTX_MACRO)
  ) u_ctx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_swap        (swap),
      .i_swap_chan   (swap_chan),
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

  // CARRIER FREQUENCY MAILBOX
  // The equalizer's phase loop adds at any time; the slot start of the
  // channel reads and clears. An add in the clearing cycle is kept for the
  // next slot. A restart empties the channel's mailbox and drops an add in the
  // same cycle.
  logic signed [      OFFLOAD_W-1:0] offload_r      [NUM_CHANNELS];
  logic        [OFFLOAD_COUNT_W-1:0] offload_count_r[NUM_CHANNELS];

  function automatic logic signed [OFFLOAD_W-1:0] sat_add(logic signed [OFFLOAD_W-1:0] sum,
                                                          logic signed [FOFF_W-1:0] value);
    logic signed [OFFLOAD_W:0] wide;
    wide = (OFFLOAD_W + 1)'(sum) + (OFFLOAD_W + 1)'(value);
    if (wide > (OFFLOAD_W + 1)'(OFFLOAD_MAX)) begin
      return OFFLOAD_MAX;
    end
    if (wide < (OFFLOAD_W + 1)'(OFFLOAD_MIN)) begin
      return OFFLOAD_MIN;
    end
    return OFFLOAD_W'(wide);
  endfunction

  // One adder serves the post of the cycle. A post in the clearing cycle
  // starts the sum on its own, selected after the adder so that the token's
  // timing stays off the add.
  logic                              post_clear;
  logic signed [      OFFLOAD_W-1:0] post_sum;
  logic        [OFFLOAD_COUNT_W-1:0] post_count;

  always_comb begin
    post_clear = swap && (swap_chan == i_foff_chan);
    post_sum   = sat_add(offload_r[i_foff_chan[CH_W-1:0]], i_foff);
    post_count = offload_count_r[i_foff_chan[CH_W-1:0]];
    if (post_count != '1) begin
      post_count = post_count + OFFLOAD_COUNT_W'(1);
    end
    if (post_clear) begin
      post_sum   = OFFLOAD_W'(i_foff);
      post_count = OFFLOAD_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        offload_r[c]       <= '0;
        offload_count_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_restart[c]) begin
          offload_r[c]       <= '0;
          offload_count_r[c] <= '0;
        end else if (i_foff_valid && (i_foff_chan == chan_t'(c))) begin
          offload_r[c]       <= post_sum;
          offload_count_r[c] <= post_count;
        end else if (swap && (swap_chan == chan_t'(c))) begin
          offload_r[c]       <= '0;
          offload_count_r[c] <= '0;
        end
      end
    end
  end

  // SLOT SETTINGS
  // Sampled with the mailbox at the slot's first beat
  logic signed [OFFLOAD_W-1:0] slot_offload_r;
  logic slot_has_offload_r;
  logic slot_enable_r;
  logic slot_track_r;
  logic signed [CFREQ_W-1:0] slot_freq_r;
  qam_e slot_order_r;
  logic end_enable_r;  // settings of the slot that ended
  logic end_track_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_enable_r <= 1'b0;
      end_enable_r  <= 1'b0;
    end else if (swap) begin
      slot_enable_r <= i_loopctl[swap_chan[CH_W-1:0]].carrier_enable;
      end_enable_r  <= slot_enable_r;
    end
  end

  // A restart in the swap cycle gives the slot a fresh context, so the sum of
  // the old epoch read in that cycle must not reach it.
  logic swap_fresh;

  assign swap_fresh = i_restart[swap_chan[CH_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (swap) begin
      slot_offload_r <= swap_fresh ? '0 : offload_r[swap_chan[CH_W-1:0]];
      slot_has_offload_r <= !swap_fresh && (offload_count_r[swap_chan[CH_W-1:0]] != '0);
      slot_track_r <= i_loopctl[swap_chan[CH_W-1:0]].carrier_track;
      slot_freq_r <= i_live[swap_chan[CH_W-1:0]].carrier_freq;
      slot_order_r <= i_mode[swap_chan[CH_W-1:0]].order;
      end_track_r <= slot_track_r;
    end
  end

  // BEAT PIPELINE
  // Tokens run on past the output for the frequency detector; only their
  // headers and data-valid flags are read there.
  logic [END_STAGE:1] stage_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  tok_t [END_STAGE:1] stage_tok_r;
  /* verilator lint_on UNUSEDSIGNAL */

  dh_beat_pipe #(
      .STAGES(END_STAGE)
  ) u_beat_pipe (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tok_valid),
      .i_tok  (i_tok),
      .o_valid(stage_valid_r),
      .o_tok  (stage_tok_r)
  );

  // OFFLOAD STEP
  // Cycle 1 of the slot's first beat adds the mailbox sum to F in the working
  // set, on the tracking gear only.
  logic offload_step;
  logic signed [FREQ_W:0] offload_sum;

  assign offload_step = stage_valid_r[1] && stage_tok_r[1].hdr.first && slot_enable_r &&
      slot_track_r && slot_has_offload_r;
  assign offload_sum = (FREQ_W + 1)'(work.freq) + (FREQ_W + 1)'(slot_offload_r);

  // NCO
  // Cycle 2 forms the phase advance from F, cycle 3 reads the phase of this
  // sample and advances it for the next one.
  derot_ctx_t               stepped;
  logic       [PHASE_W-1:0] advance_r;
  logic                     sample3;
  logic       [INDEX_W-1:0] index;

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[2]) begin
      advance_r <= slot_enable_r ? slot_freq_r + PHASE_W'(work.freq >>> (FREQ_W - PHASE_W))
                                 : slot_freq_r;
    end
  end

  assign sample3 = stage_valid_r[3] && stage_tok_r[3].data_valid;

  always_comb begin
    stepped = work;
    if (offload_step) begin
      if (offload_sum > FREQ_MAX) begin
        stepped.freq = FREQ_W'(FREQ_MAX);
      end else if (offload_sum < FREQ_MIN) begin
        stepped.freq = FREQ_W'(FREQ_MIN);
      end else begin
        stepped.freq = FREQ_W'(offload_sum);
      end
    end
    if (sample3) begin
      stepped.phase = work.phase + advance_r;
    end
  end

  assign work_we = offload_step || sample3;
  assign work_d  = stepped;

  // TABLE
  // Cycle 2 looks up the quarter-wave entries of this sample's phase, which
  // no write changes between cycles 1 and 3; cycle 3 unfolds the quadrant.
  logic        [INDEX_W-3:0] offset;
  logic signed [ TRIG_W-1:0] near_r;
  logic signed [ TRIG_W-1:0] far_r;
  logic        [        1:0] quadrant_r;
  logic signed [ TRIG_W-1:0] cos_r;
  logic signed [ TRIG_W-1:0] sin_r;

  // round to the nearest table step
  assign index = INDEX_W'((work.phase + PHASE_W'(1 << (PHASE_W - INDEX_W - 1))) >> (PHASE_W - INDEX_W));
  assign offset = index[INDEX_W-3:0];

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[2]) begin
      near_r     <= SIN_QUARTER[offset];
      far_r      <= COS_QUARTER[offset];
      quadrant_r <= index[INDEX_W-1-:2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[3]) begin
      case (quadrant_r)
        2'd0: begin
          cos_r <= far_r;
          sin_r <= near_r;
        end
        2'd1: begin
          cos_r <= -near_r;
          sin_r <= far_r;
        end
        2'd2: begin
          cos_r <= -far_r;
          sin_r <= -near_r;
        end
        default: begin
          cos_r <= near_r;
          sin_r <= -far_r;
        end
      endcase
    end
  end

  // DEROTATION
  // y = x exp(-j phase), four multipliers in cycle 4
  logic signed [PROD_W-1:0] re_cos_r;
  logic signed [PROD_W-1:0] im_sin_r;
  logic signed [PROD_W-1:0] im_cos_r;
  logic signed [PROD_W-1:0] re_sin_r;

  always_ff @(posedge i_clk) begin
    re_cos_r <= stage_tok_r[4].data.re * cos_r;
    im_sin_r <= stage_tok_r[4].data.im * sin_r;
    im_cos_r <= stage_tok_r[4].data.im * cos_r;
    re_sin_r <= stage_tok_r[4].data.re * sin_r;
  end

  function automatic logic signed [SAMPLE_W-1:0] round_sat(logic signed [PROD_W:0] sum);
    logic signed [PROD_W:0] shifted;
    shifted = (sum + (PROD_W + 1)'(1 <<< (TRIG_W - 2))) >>> (TRIG_W - 1);
    if (shifted > (PROD_W + 1)'(32767)) begin
      return 16'sd32767;
    end
    if (shifted < -(PROD_W + 1)'(32768)) begin
      return -16'sd32768;
    end
    return SAMPLE_W'(shifted);
  endfunction

  // OUTPUT TOKEN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tok_valid <= 1'b0;
    end else begin
      o_tok_valid <= stage_valid_r[LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_tok      <= stage_tok_r[LAT-1];
    o_tok.data <= '0;
    if (stage_tok_r[LAT-1].data_valid) begin
      o_tok.data.re <= round_sat((PROD_W + 1)'(re_cos_r) + (PROD_W + 1)'(im_sin_r));
      o_tok.data.im <= round_sat((PROD_W + 1)'(im_cos_r) - (PROD_W + 1)'(re_sin_r));
    end
  end

  // FREQUENCY DETECTOR
  // Band-edge detector on the rounded outputs q of the channel. With the even
  // and odd sums E and O over the window, the power difference of the upper
  // and the lower band edge is 4 Im(E conj(O)). O is rounded to 8 bits, so
  // both products are 13 x 8 and neither counts as a multiplier. The line of
  // past outputs, the lock average and the output count live in the context.
  // Working copies follow the slot's samples and leave at its end.
  localparam logic signed [AVG_W-1:0] AVG_GOOD = AVG_W'(LOCK_GOOD) <<< AVG_FRAC;
  localparam logic signed [AVG_W-1:0] AVG_BAD = AVG_W'(LOCK_BAD) <<< AVG_FRAC;
  localparam logic signed [AVG_W-1:0] AVG_FAR = AVG_W'(LOCK_FAR) <<< AVG_FRAC;
  localparam logic signed [AVG_W-1:0] AVG_FINE = AVG_W'(FINE_ENTER) <<< AVG_FRAC;
  localparam int EDGE_PROD_W = EDGE_W + SAMPLE_Q_W;
  localparam int HALF_TAPS = EDGE_TAPS / 2;

  typedef struct packed {
    logic signed [EDGE_W-1:0] re;
    logic signed [EDGE_W-1:0] im;
  } edge_t;

  function automatic logic signed [SAMPLE_Q_W-1:0] round_q(logic signed [SAMPLE_W:0] value,
                                                           logic [ORDER_SHIFT_W-1:0] shift);
    logic signed [SAMPLE_W+1:0] rounded;
    rounded = ((SAMPLE_W + 2)'(value) + ((SAMPLE_W + 2)'(1) <<< (shift - 1))) >>> shift;
    if (rounded > (SAMPLE_W + 2)'(SAMPLE_Q_MAX)) begin
      return SAMPLE_Q_W'(SAMPLE_Q_MAX);
    end
    if (rounded < -(SAMPLE_W + 2)'(SAMPLE_Q_MAX)) begin
      return -SAMPLE_Q_W'(SAMPLE_Q_MAX);
    end
    return SAMPLE_Q_W'(rounded);
  endfunction

  // Weighted sum of the taps from FIRST to LAST with the given parity
  function automatic edge_t edge_sum(sample_q_t [EDGE_TAPS-1:0] window, int first, int last,
                                     int parity);
    edge_t sum;
    sum = '0;
    for (int k = first; k <= last; k++) begin
      if (k % 2 == parity) begin
        sum.re = sum.re + EDGE_W'(window[k].re) * EDGE_W'(EDGE_COEF[k]);
        sum.im = sum.im + EDGE_W'(window[k].im) * EDGE_W'(EDGE_COEF[k]);
      end
    end
    return sum;
  endfunction

  qam_e                                    edge_order_r;
  logic                                    sample_out;
  sample_q_t                               sample_q;
  sample_q_t   [             LINE_LEN-1:0] line_use;
  sample_q_t   [            EDGE_TAPS-1:0] window_r;
  sample_q_t   [             LINE_LEN-1:0] end_line_r;
  logic        [EDGE_STAGE+6:EDGE_STAGE+1] out_valid_r;  // detector output of a sample
  logic        [EDGE_STAGE+6:EDGE_STAGE+1] out_held_r;  // that output left out of the loop and lock
  logic                                    sample_held;
  logic        [               HOLD_W-1:0] hold_use;
  logic        [               HOLD_W-1:0] hold_next;
  logic        [               HOLD_W-1:0] hold_r;
  logic        [               HOLD_W-1:0] end_hold_r;
  edge_t                                   even_low_r;
  edge_t                                   even_high_r;
  edge_t                                   odd_low_r;
  edge_t                                   odd_high_r;
  edge_t                                   even_r;
  edge_t                                   odd_r;
  edge_t                                   even_late_r;
  sample_q_t                               odd_q_r;
  logic signed [          EDGE_PROD_W-1:0] prod_a_r;
  logic signed [          EDGE_PROD_W-1:0] prod_b_r;
  logic signed [                 FD_W-1:0] output_r;
  logic signed [               FSUM_W-1:0] slot_sum_r;
  logic signed [                AVG_W-1:0] delta_r;
  logic signed [                AVG_W-1:0] average_r;
  logic signed [                AVG_W-1:0] average_use;
  logic signed [                AVG_W-1:0] average_use_late;
  logic        [             SETTLE_W-1:0] settle_r;
  logic        [             SETTLE_W-1:0] settle_use;
  logic                                    out_used;
  logic                                    slot_used_r;  // an output of the slot was taken
  logic                                    slot_held_r;  // an output of the slot was held

  // Order of the slot at this stage, from its first token on
  always_ff @(posedge i_clk) begin
    if (stage_valid_r[EDGE_STAGE-1] && stage_tok_r[EDGE_STAGE-1].hdr.first) begin
      edge_order_r <= slot_order_r;
    end
  end

  // Cycle 6: the rounded output enters the window
  assign sample_out = stage_valid_r[EDGE_STAGE] && stage_tok_r[EDGE_STAGE].data_valid;
  assign line_use = stage_tok_r[EDGE_STAGE].hdr.first ? work.line : window_r[LINE_LEN-1:0];
  assign sample_q.re = round_q((SAMPLE_W + 1)'(o_tok.data.re), sample_shift(edge_order_r));
  assign sample_q.im = round_q((SAMPLE_W + 1)'(o_tok.data.im), sample_shift(edge_order_r));

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[EDGE_STAGE]) begin
      if (sample_out) begin
        window_r <= {line_use, sample_q};
      end else begin
        window_r[LINE_LEN-1:0] <= line_use;
      end
      if (stage_tok_r[EDGE_STAGE].hdr.last) begin
        end_line_r <= sample_out ? {line_use[LINE_LEN-2:0], sample_q} : line_use;
      end
    end
  end

  // Level-step hold: a flagged token restarts the count, and every later
  // sample is held while the count runs down
  assign hold_use = stage_tok_r[EDGE_STAGE].hdr.first ? work.hold : hold_r;
  assign sample_held = sample_out && (stage_tok_r[EDGE_STAGE].hold || hold_use != '0);

  always_comb begin
    hold_next = hold_use;
    if (stage_tok_r[EDGE_STAGE].hold) begin
      hold_next = HOLD_W'(HOLD_SPAN);
    end else if (sample_out && hold_use != '0) begin
      hold_next = hold_use - HOLD_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[EDGE_STAGE]) begin
      hold_r <= hold_next;
      if (stage_tok_r[EDGE_STAGE].hdr.last) begin
        end_hold_r <= hold_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
      out_held_r  <= '0;
    end else begin
      out_valid_r <= {out_valid_r[EDGE_STAGE+5:EDGE_STAGE+1], sample_out};
      out_held_r  <= {out_held_r[EDGE_STAGE+5:EDGE_STAGE+1], sample_held};
    end
  end

  // Cycles 7 and 8: even and odd sums in two halves
  always_ff @(posedge i_clk) begin
    even_low_r  <= edge_sum(window_r, 0, HALF_TAPS - 1, 0);
    even_high_r <= edge_sum(window_r, HALF_TAPS, EDGE_TAPS - 1, 0);
    odd_low_r   <= edge_sum(window_r, 0, HALF_TAPS - 1, 1);
    odd_high_r  <= edge_sum(window_r, HALF_TAPS, EDGE_TAPS - 1, 1);
  end

  always_ff @(posedge i_clk) begin
    even_r.re <= even_low_r.re + even_high_r.re;
    even_r.im <= even_low_r.im + even_high_r.im;
    odd_r.re  <= odd_low_r.re + odd_high_r.re;
    odd_r.im  <= odd_low_r.im + odd_high_r.im;
  end

  // Cycle 9: odd sum rounded, cycle 10: products
  always_ff @(posedge i_clk) begin
    even_late_r <= even_r;
    odd_q_r.re  <= round_q((SAMPLE_W + 1)'(odd_r.re), ORDER_SHIFT_W'(ODD_SHIFT));
    odd_q_r.im  <= round_q((SAMPLE_W + 1)'(odd_r.im), ORDER_SHIFT_W'(ODD_SHIFT));
  end

  always_ff @(posedge i_clk) begin
    prod_a_r <= even_late_r.im * odd_q_r.re;
    prod_b_r <= even_late_r.re * odd_q_r.im;
  end

  // The output shift travels with the sample, because the next slot's order
  // reaches this stage while the last samples of a slot are still in the sums
  logic [4:0][ORDER_SHIFT_W-1:0] out_shift_r;

  always_ff @(posedge i_clk) begin
    out_shift_r <= {out_shift_r[3:0], output_shift(edge_order_r)};
  end

  // Cycle 11: the output, scaled by the order
  always_ff @(posedge i_clk) begin
    output_r <= FD_W'((FD_W'(prod_a_r) - FD_W'(prod_b_r)) <<< out_shift_r[4]);
  end

  // Cycle 12: slot sum, distance to the lock average and the output count.
  // A held output changes none of them.
  assign average_use = stage_tok_r[EDGE_STAGE+6].hdr.first ? work.average : average_r;
  assign average_use_late = stage_tok_r[EDGE_STAGE+7].hdr.first ? work.average : average_r;
  assign settle_use = stage_tok_r[EDGE_STAGE+6].hdr.first ? work.settle : settle_r;

  assign out_used = out_valid_r[EDGE_STAGE+6] && !out_held_r[EDGE_STAGE+6];

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[EDGE_STAGE+6]) begin
      if (stage_tok_r[EDGE_STAGE+6].hdr.first) begin
        slot_sum_r  <= out_used ? FSUM_W'(output_r) : '0;
        slot_used_r <= out_used;
        slot_held_r <= out_held_r[EDGE_STAGE+6];
      end else begin
        if (out_used) begin
          slot_sum_r <= slot_sum_r + FSUM_W'(output_r);
        end
        slot_used_r <= slot_used_r || out_used;
        slot_held_r <= slot_held_r || out_held_r[EDGE_STAGE+6];
      end
      delta_r  <= out_used ? (AVG_W'(output_r) <<< AVG_FRAC) - average_use : '0;
      settle_r <= settle_use + SETTLE_W'(out_used && !settle_use[SETTLE_W-1]);
    end
  end

  // Cycle 13: lock average
  always_ff @(posedge i_clk) begin
    if (stage_valid_r[EDGE_STAGE+7]) begin
      average_r <= average_use_late + (delta_r >>> AVG_SHIFT);
    end
  end

  // FREQUENCY LOOP STEP
  // After the slot's last output the summed detector output steps F by
  // KI_MANTISSA x 2^(10 - KI_SHIFT) of the acquisition gain, or 2^FINE_SHIFT
  // less once the channel has seen frequency lock, in three cycles on the
  // retired set: scale, shift, add and clamp.
  // The detector has no proportional path, so KP of the acquisition gain is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  loop_gain_t                 end_gain_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [         5:0] end_shift;
  logic signed [FSUM_W+4-1:0] fll_weighted_r;
  logic        [         5:0] fll_shift_r;
  logic signed [  FREQ_W-1:0] fll_step_r;
  logic signed [    FREQ_W:0] fll_sum;
  logic                       fll_on;
  logic signed [   AVG_W-1:0] end_average_r;
  logic        [SETTLE_W-1:0] end_settle_r;
  logic                       end_good_r;
  logic                       end_bad_r;
  logic                       end_far_r;
  logic                       end_near_r;
  logic                       end_fine;
  logic                       end_counts;

  // The gain is taken a cycle ahead of its use, off the path from the tuning
  // registers through the channel select into the scaling.
  always_ff @(posedge i_clk) begin
    end_gain_r <= i_tune[stage_tok_r[EDGE_STAGE+6].hdr.chan[CH_W-1:0]].carrier_acq;
  end

  assign end_shift = {1'b0, end_gain_r.ki_shift} + (retired.fine ? 6'(FINE_SHIFT) : 6'd0);

  always_ff @(posedge i_clk) begin
    fll_weighted_r <= (FSUM_W + 4)'(slot_sum_r) * $signed({1'b0, end_gain_r.ki_mantissa});
    fll_shift_r    <= end_shift;
    fll_step_r     <= FREQ_W'(((FSUM_W + 14)'(fll_weighted_r) <<< 10) >>> fll_shift_r);
  end

  // A slot whose outputs were all held gives no verdict
  assign end_counts = slot_used_r || !slot_held_r;

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[EDGE_STAGE+8] && stage_tok_r[EDGE_STAGE+8].hdr.last) begin
      end_average_r <= average_r;
      end_settle_r  <= settle_r;
      end_good_r    <= end_counts && (average_r < AVG_GOOD) && (average_r > -AVG_GOOD);
      end_bad_r     <= end_counts && ((average_r > AVG_BAD) || (average_r < -AVG_BAD));
      end_far_r     <= end_counts && ((average_r > AVG_FAR) || (average_r < -AVG_FAR));
      end_near_r    <= end_counts && (average_r < AVG_FINE) && (average_r > -AVG_FINE);
    end
  end

  // Cycle 15 of the last beat: the slot's results go to the retired set
  assign fll_on   = end_enable_r && !end_track_r;
  assign fll_sum  = (FREQ_W + 1)'(retired.freq) + (FREQ_W + 1)'(fll_step_r);
  assign end_fine = end_settle_r[SETTLE_W-1] && (end_near_r || (retired.fine && !end_bad_r));

  always_comb begin
    retired_d         = retired;
    retired_d.line    = end_line_r;
    retired_d.average = end_average_r;
    retired_d.settle  = end_settle_r;
    retired_d.fine    = end_fine;
    retired_d.hold    = end_hold_r;
    if (fll_on) begin
      if (fll_sum > FREQ_MAX) begin
        retired_d.freq = FREQ_W'(FREQ_MAX);
      end else if (fll_sum < FREQ_MIN) begin
        retired_d.freq = FREQ_W'(FREQ_MIN);
      end else begin
        retired_d.freq = FREQ_W'(fll_sum);
      end
    end
  end

  assign retired_we = stage_valid_r[END_STAGE] && stage_tok_r[END_STAGE].hdr.last;

  // LOCK DETECTOR
  // Posted after each slot with the carrier loop enabled, once the average
  // has seen 2^(AVG_SHIFT+1) outputs since the channel started.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lock_valid <= 1'b0;
    end else begin
      o_lock_valid <= retired_we && end_enable_r && end_settle_r[SETTLE_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_lock.chan  <= stage_tok_r[END_STAGE].hdr.chan;
    o_lock.epoch <= stage_tok_r[END_STAGE].hdr.epoch;
    o_lock.good  <= end_good_r;
    o_lock.bad   <= end_track_r ? end_far_r : end_bad_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tok_valid |=> !i_tok_valid ##1 !i_tok_valid)
  else $error("dh_derot: tokens closer than one beat");

  a_work_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[3] |-> work_chan == stage_tok_r[3].hdr.chan)
  else
    $error(
        "dh_derot: beat of channel %0d with channel %0d working", stage_tok_r[3].hdr.chan, work_chan
    );

  a_table_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[2] |-> work_chan == stage_tok_r[2].hdr.chan)
  else
    $error(
        "dh_derot: table read of channel %0d with channel %0d working",
        stage_tok_r[2].hdr.chan,
        work_chan
    );

  a_foff_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_foff_valid |-> int'(i_foff_chan) < NUM_CHANNELS)
  else $error("dh_derot: frequency post for channel %0d out of range", i_foff_chan);

  a_offload_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[1] && stage_tok_r[1].hdr.first |-> work_chan == stage_tok_r[1].hdr.chan)
  else
    $error(
        "dh_derot: offload step of channel %0d with channel %0d working",
        stage_tok_r[1].hdr.chan,
        work_chan
    );

  a_hold_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_tok_valid |-> ##LAT o_tok_valid && o_tok.hold == $past(
      i_tok.hold, LAT
  ))
  else $error("dh_derot: level-step flag changed in the pipeline");

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_mailbox_checks
    a_empty_mailbox :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offload_count_r[c] == '0 |-> offload_r[c] == '0)
    else $error("dh_derot: mailbox of channel %0d holds a sum without a post", c);
  end

  a_edge_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[EDGE_STAGE] && stage_tok_r[EDGE_STAGE].hdr.first |->
      work_chan == stage_tok_r[EDGE_STAGE].hdr.chan)
  else
    $error(
        "dh_derot: first output of channel %0d read another context",
        stage_tok_r[EDGE_STAGE].hdr.chan
    );

  a_retired_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retired_we |-> retired_open && retired_chan == stage_tok_r[END_STAGE].hdr.chan)
  else
    $error(
        "dh_derot: slot end of channel %0d with channel %0d retired",
        stage_tok_r[END_STAGE].hdr.chan,
        retired_chan
    );

  a_one_post_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lock_valid |=> !o_lock_valid [* SLOT_CYCLES - 1])
  else $error("dh_derot: two lock posts in one slot");
`endif

endmodule
