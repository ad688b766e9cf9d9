// Timing NCO and decimating Farrow interpolator to two samples per symbol.
module dh_interp
  import dh_pkg::*;
  import dh_interp_coef_pkg::*;
  import dh_interp_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CHANNELS-1:0] i_restart,
    input mode_t [NUM_CHANNELS-1:0] i_mode,
    input loopctl_t [NUM_CHANNELS-1:0] i_loopctl,

    input  logic i_tok_valid,
    input  tok_t i_tok,
    output logic o_tok_valid,
    output tok_t o_tok,

    // TIMING MAILBOX
    input logic i_tim_valid,
    input chan_t i_tim_chan,
    input logic signed [TIM_W-1:0] i_tim_prop,
    input logic signed [TIM_W-1:0] i_tim_integ,

    output logic  o_clamp_valid,
    output chan_t o_clamp_chan
);

  localparam int CH_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam string CTX_MACRO = "fakeram7_64x256";  // 3 rows of 256 bits per channel
  localparam int WEIGHTS_STAGE = 4;  // a sample enters the weights in this cycle after i_tok_valid
  localparam int TAPS_STAGE = WEIGHTS_STAGE + WEIGHTS_DEPTH;  // weights ready
  localparam int BACK_STAGE = TAPS_STAGE + 3;  // accumulators update in this cycle
  localparam int LATENCY = BACK_STAGE + 2;  // cycles from i_tok_valid to o_tok_valid
  localparam int PIPE = LATENCY - 1;
  localparam int TAP_MULTS = (2 * TAPS + BEAT_CYCLES - 1) / BEAT_CYCLES;
  localparam int DRAIN_CYCLES = BACK_STAGE - BEAT_CYCLES;
  localparam int SUM_W = PEND_W + 1;
  localparam int CW_W = ADV_W + 2;  // ratio plus signed frequency term
  localparam int PROD_W = W_W + XR_W;
  localparam int PROD_SHIFT = W_FRAC + XR_FRAC - ACC_FRAC;
  localparam int OUT_SHIFT = ACC_FRAC - (SAMPLE_W - 1);
  localparam interp_ctx_t RESET_CTX = '{
      on_time: (FIRST_WRAP % 2 == 0),
      warm: WARM_W'(WARMUP),
      default: '0
  };

  function automatic logic signed [PEND_W-1:0] sat_pend(logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(2 ** (PEND_W - 1) - 1)) begin
      return {1'b0, {(PEND_W - 1) {1'b1}}};
    end else if (value < -SUM_W'(2 ** (PEND_W - 1))) begin
      return {1'b1, {(PEND_W - 1) {1'b0}}};
    end
    return PEND_W'(value);
  endfunction

  // MAILBOX
  logic signed [TIM_W-1:0] integ_r[NUM_CHANNELS];
  logic signed [TIM_W-1:0] integ_nxt[NUM_CHANNELS];
  logic signed [PEND_W-1:0] prop_sum_r[NUM_CHANNELS];
  logic signed [PEND_W-1:0] prop_sum_nxt[NUM_CHANNELS];
  logic [3:0] prop_count_r[NUM_CHANNELS];
  logic [3:0] prop_count_nxt[NUM_CHANNELS];

  logic signed [PEND_W-1:0] prop_sum_added[NUM_CHANNELS];
  logic swap;
  logic [CH_W-1:0] tok_ch;
  logic [CH_W-1:0] tim_ch;

  // Posts are registered before the saturating add.
  logic tim_valid_r;
  chan_t tim_chan_r;
  logic signed [TIM_W-1:0] tim_prop_r;
  logic signed [TIM_W-1:0] tim_integ_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tim_valid_r <= 1'b0;
    end else begin
      tim_valid_r <= i_tim_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    tim_chan_r  <= i_tim_chan;
    tim_prop_r  <= i_tim_prop;
    tim_integ_r <= i_tim_integ;
  end

  assign swap   = i_tok_valid && i_tok.hdr.first;
  assign tok_ch = i_tok.hdr.chan[CH_W-1:0];
  assign tim_ch = tim_chan_r[CH_W-1:0];

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      prop_sum_added[c] = sat_pend(SUM_W'(prop_sum_r[c]) + SUM_W'(tim_prop_r));
    end
  end

  // The slot's first beat takes the proportional sum and clears it. A post in
  // the same cycle starts the new sum, so no error is lost or applied twice.
  // The sums are formed from registers alone, and the token only selects
  // among them, since it arrives late in the cycle.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic clear;
      logic post;
      clear = swap && (tok_ch == CH_W'(c));
      post = tim_valid_r && (tim_ch == CH_W'(c));
      integ_nxt[c] = post ? tim_integ_r : integ_r[c];
      if (post) begin
        prop_sum_nxt[c]   = clear ? PEND_W'(tim_prop_r) : prop_sum_added[c];
        prop_count_nxt[c] = clear ? 4'd1 : prop_count_r[c] + 4'd1;
      end else begin
        prop_sum_nxt[c]   = clear ? '0 : prop_sum_r[c];
        prop_count_nxt[c] = clear ? '0 : prop_count_r[c];
      end
      if (i_restart[c]) begin
        integ_nxt[c] = '0;
        prop_sum_nxt[c] = '0;
        prop_count_nxt[c] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        integ_r[c] <= '0;
        prop_sum_r[c] <= '0;
        prop_count_r[c] <= '0;
      end
    end else begin
      integ_r <= integ_nxt;
      prop_sum_r <= prop_sum_nxt;
      prop_count_r <= prop_count_nxt;
    end
  end

  // SLOT SETTINGS
  // The slot's first beat selects its channel's ratio and frequency term and
  // takes the proportional sum. The control word (ratio plus frequency term,
  // clamped to 0 .. 1.0) is formed in the next cycle, ahead of its first use.
  logic started_r;
  logic [RATIO_W-1:0] slot_ratio_r;
  logic signed [TIM_W-1:0] slot_integ_r;
  logic [ADV_W-1:0] slot_cw_r;
  logic slot_clip_r;
  logic [GAIN_W-1:0] slot_gain_r;
  logic signed [PEND_W-1:0] take_nxt;
  logic signed [CW_W-1:0] cw_sum;
  logic swap_r;

  always_comb begin
    take_nxt = '0;
    if (swap && i_loopctl[tok_ch].timing_enable && !i_restart[tok_ch]) begin
      take_nxt = prop_sum_r[tok_ch];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      swap_r <= 1'b0;
    end else begin
      started_r <= started_r || swap;
      swap_r <= swap;
    end
  end

  always_ff @(posedge i_clk) begin
    if (swap) begin
      slot_ratio_r <= i_mode[tok_ch].ratio;
      slot_integ_r <= i_loopctl[tok_ch].timing_enable && !i_restart[tok_ch] ? integ_r[tok_ch] : '0;
      slot_gain_r  <= i_mode[tok_ch].ratio[RATIO_W-1-:GAIN_W];
    end
  end

  assign cw_sum = CW_W'(slot_ratio_r) + CW_W'(slot_integ_r);

  always_ff @(posedge i_clk) begin
    if (swap_r) begin
      if (cw_sum < 0) begin
        slot_cw_r   <= '0;
        slot_clip_r <= 1'b1;
      end else if (cw_sum > CW_W'(ADV_MAX)) begin
        slot_cw_r   <= ADV_MAX;
        slot_clip_r <= 1'b1;
      end else begin
        slot_cw_r   <= ADV_W'(cw_sum);
        slot_clip_r <= 1'b0;
      end
    end
  end

  // CONTEXT
  interp_ctx_t work;
  interp_ctx_t retired;
  interp_ctx_t work_d;
  interp_ctx_t retired_d;
  logic work_we;
  logic retired_we;
  chan_t work_chan;
  chan_t retired_chan;
  logic retired_open;

  dh_ctx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (INTERP_CTX_W),
      .WORD_W      (256),
      .DRAIN_CYCLES(DRAIN_CYCLES),
      .RESET_CTX   (RESET_CTX),
      .MACRO       (CTX_MACRO)
  ) u_ctx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_swap        (swap),
      .i_swap_chan   (i_tok.hdr.chan),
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

  // TOKEN PIPELINE
  // The sample rides with the token to stage 2, the header to the output.
  localparam int DATA_STAGES = 3;

  logic [PIPE-1:0] beat_r;  // token of the beat in stage k
  logic [PIPE-1:0] live_r;  // beat seen after the first swap
  logic [PIPE-1:0] moved_r;  // a later slot has taken the working set since
  tok_t tok_r[DATA_STAGES];
  beat_hdr_t hdr_r[DATA_STAGES:PIPE-1];
  logic hold_r[DATA_STAGES:PIPE-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r  <= '0;
      live_r  <= '0;
      moved_r <= '0;
    end else begin
      beat_r  <= {beat_r[PIPE-2:0], i_tok_valid};
      live_r  <= {live_r[PIPE-2:0], i_tok_valid && (started_r || swap)};
      moved_r <= {moved_r[PIPE-2:0] | {(PIPE - 1) {swap}}, 1'b0};
    end
  end

  always_ff @(posedge i_clk) begin
    tok_r[0] <= i_tok;
    for (int s = 1; s < DATA_STAGES; s++) begin
      tok_r[s] <= tok_r[s-1];
    end
    hdr_r[DATA_STAGES]  <= tok_r[DATA_STAGES-1].hdr;
    hold_r[DATA_STAGES] <= tok_r[DATA_STAGES-1].hold;
    for (int s = DATA_STAGES + 1; s < PIPE; s++) begin
      hdr_r[s]  <= hdr_r[s-1];
      hold_r[s] <= hold_r[s-1];
    end
  end

  // Stage k of the pipeline holds the beat of cycle k + 1 after i_tok_valid.
  logic front1;
  logic front2;
  logic front3;
  logic sample3;
  logic back;

  assign front1 = live_r[0];
  assign front2 = live_r[1];
  assign front3 = live_r[2];
  assign sample3 = front3 && tok_r[2].data_valid;
  assign back = live_r[BACK_STAGE-1];

  // NCO
  logic signed [PEND_W-1:0] take_r;
  logic signed [PEND_W-1:0] pend2_r;
  logic signed [PEND_W-1:0] pend3_r;
  logic signed [SUM_W-1:0] sum3_r;
  logic [ADV_W-1:0] adv;
  logic signed [PEND_W-1:0] pending_nxt;
  logic clip;
  logic [ADV_W-1:0] phase_sum;

  always_ff @(posedge i_clk) begin
    take_r <= take_nxt;
    if (front1) begin
      pend2_r <= sat_pend(SUM_W'(work.pending) + SUM_W'(take_r));
    end
    if (front2) begin
      pend3_r <= pend2_r;
      sum3_r  <= SUM_W'(pend2_r) + SUM_W'(slot_cw_r);
    end
  end

  // The advance per input sample is held to 0 .. 1.0 output interval, and what
  // the clamp holds back of a phase step is carried to the next samples. A
  // sample can then end at most one output interval, so no T/2 sample is lost.
  always_comb begin
    adv = '0;
    pending_nxt = pend3_r;
    clip = 1'b0;
    if (sample3) begin
      clip = slot_clip_r;
      if (sum3_r < 0) begin
        pending_nxt = PEND_W'(sum3_r);
        clip = 1'b1;
      end else if (sum3_r > SUM_W'(ADV_MAX)) begin
        adv = ADV_MAX;
        pending_nxt = PEND_W'(sum3_r - SUM_W'(ADV_MAX));
        clip = 1'b1;
      end else begin
        adv = ADV_W'(sum3_r);
        pending_nxt = '0;
      end
    end
    phase_sum = ADV_W'(work.phase) + adv;
  end

  // FARROW DATAPATH
  // A wrap while the warm-up count is not zero forms an interpolant that is
  // dropped at the output.
  logic [PHASE_W-1:0] mu4_r;
  logic wrap_r[4:BACK_STAGE];
  logic strobe_r[4:BACK_STAGE];
  logic sample_r[4:BACK_STAGE];
  logic drop_r[4:BACK_STAGE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_clamp_valid <= 1'b0;
    end else begin
      o_clamp_valid <= sample3 && clip;
    end
  end

  always_ff @(posedge i_clk) begin
    o_clamp_chan <= tok_r[2].hdr.chan;
    mu4_r <= phase_sum[PHASE_W-1:0];
    wrap_r[4] <= phase_sum[PHASE_W];
    strobe_r[4] <= work.on_time;
    sample_r[4] <= sample3;
    drop_r[4] <= (work.warm != '0);
    for (int s = 5; s <= BACK_STAGE; s++) begin
      wrap_r[s]   <= wrap_r[s-1];
      strobe_r[s] <= strobe_r[s-1];
      sample_r[s] <= sample_r[s-1];
      drop_r[s]   <= drop_r[s-1];
    end
  end

  logic weights_valid;
  weight_t [TAPS-1:0] weight;
  logic signed [XR_W-1:0] xr_re;
  logic signed [XR_W-1:0] xr_im;

  // The gain travels with the sample, since the last beats of a slot reach
  // the weights after the next slot has latched its own.
  logic weights_in;
  cplx_t x4_r;
  logic [GAIN_W-1:0] gain4_r;
  assign weights_in = beat_r[WEIGHTS_STAGE-1];

  always_ff @(posedge i_clk) begin
    x4_r <= tok_r[2].data;
    gain4_r <= slot_gain_r;
  end

  dh_interp_weights u_weights (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (weights_in),
      .i_mu    (mu4_r),
      .i_x     (x4_r),
      .i_gain  (gain4_r),
      .o_valid (weights_valid),
      .o_weight(weight),
      .o_xr_re (xr_re),
      .o_xr_im (xr_im)
  );

  // TAP MULTIPLIERS
  // The weights hold for a whole beat, so the 2 x TAPS products share
  // TAP_MULTS multipliers over its three cycles. Multiplier m forms product
  // q = 3m + s in cycle s, the real part of tap q / 2 for even q and the
  // imaginary part for odd q. Slots 0 and 1 are held until slot 2 is done.
  logic [2:0] tap_stage_r;  // cycles 1 .. 3 after weights_valid
  logic tap_slot1;
  logic tap_slot2;
  logic [BEAT_CYCLES-1:0] tap_slot;  // one-hot slot of the beat
  weight_t tap_w[TAP_MULTS];
  logic signed [XR_W-1:0] tap_x[TAP_MULTS];
  logic signed [PROD_W-1:0] tap_p_r[TAP_MULTS];
  acc_t tap_slot0_r[TAP_MULTS];
  acc_t tap_slot1_r[TAP_MULTS];
  acc_t prod_re[TAPS];
  acc_t prod_im[TAPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_stage_r <= '0;
    end else begin
      tap_stage_r <= {tap_stage_r[1:0], weights_valid};
    end
  end

  assign tap_slot1 = tap_stage_r[0];
  assign tap_slot2 = tap_stage_r[1];

  always_comb begin
    tap_slot = {tap_slot2, tap_slot1, !(tap_slot1 || tap_slot2)};
    for (int m = 0; m < TAP_MULTS; m++) begin
      tap_w[m] = '0;
      tap_x[m] = '0;
      for (int slot = 0; slot < BEAT_CYCLES; slot++) begin
        if (tap_slot[slot] && (BEAT_CYCLES * m + slot < 2 * TAPS)) begin
          tap_w[m] = weight[(BEAT_CYCLES*m+slot)/2];
          tap_x[m] = ((BEAT_CYCLES * m + slot) % 2 == 1) ? xr_im : xr_re;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < TAP_MULTS; m++) begin
      tap_p_r[m] <= PROD_W'(tap_w[m]) * PROD_W'(tap_x[m]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < TAP_MULTS; m++) begin
      if (tap_stage_r[0]) begin
        tap_slot0_r[m] <= ACC_W'(tap_p_r[m] >>> PROD_SHIFT);
      end
      if (tap_stage_r[1]) begin
        tap_slot1_r[m] <= ACC_W'(tap_p_r[m] >>> PROD_SHIFT);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < 2 * TAPS; q++) begin
      acc_t value;
      case (q % BEAT_CYCLES)
        0: value = tap_slot0_r[q/BEAT_CYCLES];
        1: value = tap_slot1_r[q/BEAT_CYCLES];
        default: value = ACC_W'(tap_p_r[q/BEAT_CYCLES] >>> PROD_SHIFT);
      endcase
      if (q % 2 == 0) begin
        prod_re[q/2] = value;
      end else begin
        prod_im[q/2] = value;
      end
    end
  end

  // ACCUMULATORS
  // The last beats of a slot reach this stage after the swap, so they update
  // the retired set while the drain window is open.
  interp_ctx_t acc_in;
  interp_ctx_t acc_out;
  logic back_retired;
  logic back_sample;
  logic back_wrap;
  acc_t emit_re;
  acc_t emit_im;

  // A registered flag instead of a channel compare, since the select fans out
  // to every accumulator.
  assign back_retired = back && moved_r[BACK_STAGE-1];
  assign back_sample = back && sample_r[BACK_STAGE];
  assign back_wrap = wrap_r[BACK_STAGE];

  always_comb begin
    acc_in  = back_retired ? retired : work;
    acc_out = acc_in;
    for (int j = 0; j < TAPS; j++) begin
      acc_t shifted_re;
      acc_t shifted_im;
      if (!back_wrap) begin
        shifted_re = acc_in.acc_re[j];
        shifted_im = acc_in.acc_im[j];
      end else if (j == TAPS - 1) begin
        shifted_re = '0;
        shifted_im = '0;
      end else begin
        shifted_re = acc_in.acc_re[j+1];
        shifted_im = acc_in.acc_im[j+1];
      end
      acc_out.acc_re[j] = shifted_re + prod_re[j];
      acc_out.acc_im[j] = shifted_im + prod_im[j];
    end
    emit_re = acc_in.acc_re[0];
    emit_im = acc_in.acc_im[0];
  end

  // CONTEXT WRITES
  // NCO fields are written at stage 3 and accumulators at BACK_STAGE, and the
  // working-set write merges both for beats whose stages meet in one cycle.
  logic back_work;

  assign back_work = back_sample && !back_retired;

  always_comb begin
    work_d = work;
    if (front3) begin
      work_d.pending = pending_nxt;
      work_d.phase   = phase_sum[PHASE_W-1:0];
      work_d.on_time = work.on_time ^ phase_sum[PHASE_W];
      if (phase_sum[PHASE_W] && (work.warm != '0)) begin
        work_d.warm = work.warm - 1'b1;
      end
    end
    if (back_work) begin
      work_d.acc_re = acc_out.acc_re;
      work_d.acc_im = acc_out.acc_im;
    end
    work_we = front3 || back_work;
    retired_we = back_sample && back_retired;
    retired_d = acc_out;
  end

  // OUTPUT
  logic emit_r;
  logic emit_strobe_r;
  acc_t emit_re_r;
  acc_t emit_im_r;

  function automatic logic signed [SAMPLE_W-1:0] round_sat(acc_t value);
    logic signed [ACC_W:0] rounded;
    rounded = (ACC_W + 1)'(value) + (ACC_W + 1)'(2 ** (OUT_SHIFT - 1));
    rounded = rounded >>> OUT_SHIFT;
    if (rounded > (ACC_W + 1)'(2 ** (SAMPLE_W - 1) - 1)) begin
      return {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    end else if (rounded < -(ACC_W + 1)'(2 ** (SAMPLE_W - 1))) begin
      return {1'b1, {(SAMPLE_W - 1) {1'b0}}};
    end
    return SAMPLE_W'(rounded);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_r <= 1'b0;
      o_tok_valid <= 1'b0;
    end else begin
      emit_r <= back_sample && back_wrap && !drop_r[BACK_STAGE];
      o_tok_valid <= beat_r[PIPE-1];
    end
  end

  always_ff @(posedge i_clk) begin
    emit_strobe_r <= strobe_r[BACK_STAGE];
    emit_re_r <= emit_re;
    emit_im_r <= emit_im;
    o_tok.hdr <= hdr_r[PIPE-1];
    o_tok.hold <= hold_r[PIPE-1];
    o_tok.data_valid <= emit_r;
    o_tok.strobe <= emit_r && emit_strobe_r;
    o_tok.data.re <= emit_r ? round_sat(emit_re_r) : '0;
    o_tok.data.im <= emit_r ? round_sat(emit_im_r) : '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tok_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_valid |=> !i_tok_valid ##1 !i_tok_valid)
  else $error("dh_interp: tokens closer than one beat");

  a_one_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sample3 |-> (adv <= ADV_MAX))
  else $error("dh_interp: advance above one output interval");

  a_weights_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (weights_valid == beat_r[TAPS_STAGE-1]) && (tap_stage_r[2] == beat_r[BACK_STAGE-1]))
  else $error("dh_interp: weights out of step with the token pipeline");

  a_back_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    back_retired |-> retired_open && (retired_chan == hdr_r[BACK_STAGE-1].chan))
  else
    $error(
        "dh_interp: late beat of channel %0d outside the drain window", hdr_r[BACK_STAGE-1].chan
    );

  a_back_working :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    back && !back_retired |-> (work_chan == hdr_r[BACK_STAGE-1].chan))
  else
    $error(
        "dh_interp: beat of channel %0d took the working set of channel %0d",
        hdr_r[BACK_STAGE-1].chan,
        work_chan
    );

  a_front_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    front1 |-> (work_chan == tok_r[0].hdr.chan))
  else
    $error(
        "dh_interp: NCO beat of channel %0d with channel %0d working", tok_r[0].hdr.chan, work_chan
    );

  a_mailbox_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tim_valid_r |-> (prop_count_r[tim_ch] != 4'hf))
  else $error("dh_interp: channel %0d posted fifteen errors without a slot", tim_chan_r);

  a_tim_chan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tim_valid |-> (int'(i_tim_chan) < NUM_CHANNELS))
  else $error("dh_interp: timing post for channel %0d out of range", i_tim_chan);
`endif

endmodule
