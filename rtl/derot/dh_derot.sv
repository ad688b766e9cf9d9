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

    input logic               i_perr_valid,
    input chan_t              i_perr_chan,
    input logic signed [15:0] i_perr,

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
  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam logic signed [ESUM_W-1:0] ESUM_MAX = (ESUM_W'(1) <<< (ESUM_W - 1)) - ESUM_W'(1);
  localparam logic signed [ESUM_W-1:0] ESUM_MIN = -(ESUM_W'(1) <<< (ESUM_W - 1));
  localparam logic signed [FREQ_W:0] FREQ_MAX = ((FREQ_W + 1)'(1) <<< (FREQ_W - 1)) - (FREQ_W + 1)'(1);
  localparam logic signed [FREQ_W:0] FREQ_MIN = -((FREQ_W + 1)'(1) <<< (FREQ_W - 1));

  // CONTEXT STORE
  derot_ctx_t work;
  derot_ctx_t work_d;
  logic       work_we;
  logic       retired_open;
  chan_t      work_chan;
  logic       swap;
  chan_t      swap_chan;

  assign swap      = i_tok_valid && i_tok.hdr.first;
  assign swap_chan = i_tok.hdr.chan;

  // Every context write lands before the next swap, so the retired set is
  // never read or written and its outputs stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  dh_ctx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (CTX_W),
      .WORD_W      (CTX_W),
      .DRAIN_CYCLES(0),
      .RESET_CTX   ('0),
      .MACRO       ("auto")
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
      .o_retired_chan(),
      .o_retired_open(retired_open),
      .o_retired     (),
      .i_retired_we  (1'b0),
      .i_retired_d   ('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PHASE ERROR MAILBOX
  // The slicer adds at any time; the slot start of the channel reads and
  // clears. An add in the clearing cycle is kept for the next slot. A restart
  // empties the channel's mailbox and drops an add in the same cycle.
  logic signed [  ESUM_W-1:0] esum_r  [NUM_CHANNELS];
  logic        [ECOUNT_W-1:0] ecount_r[NUM_CHANNELS];

  function automatic logic signed [ESUM_W-1:0] sat_add(logic signed [ESUM_W-1:0] sum,
                                                       logic signed [PERR_W-1:0] value);
    logic signed [ESUM_W:0] wide;
    wide = (ESUM_W + 1)'(sum) + (ESUM_W + 1)'(value);
    if (wide > (ESUM_W + 1)'(ESUM_MAX)) begin
      return ESUM_MAX;
    end
    if (wide < (ESUM_W + 1)'(ESUM_MIN)) begin
      return ESUM_MIN;
    end
    return ESUM_W'(wide);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        esum_r[c]   <= '0;
        ecount_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        logic                       clear;
        logic                       add;
        logic signed [  ESUM_W-1:0] base_sum;
        logic        [ECOUNT_W-1:0] base_count;
        clear      = swap && (swap_chan == chan_t'(c));
        add        = i_perr_valid && (i_perr_chan == chan_t'(c));
        base_sum   = clear ? '0 : esum_r[c];
        base_count = clear ? '0 : ecount_r[c];
        if (i_restart[c]) begin
          esum_r[c]   <= '0;
          ecount_r[c] <= '0;
        end else if (add) begin
          esum_r[c]   <= sat_add(base_sum, i_perr);
          ecount_r[c] <= (base_count == '1) ? base_count : base_count + ECOUNT_W'(1);
        end else begin
          esum_r[c]   <= base_sum;
          ecount_r[c] <= base_count;
        end
      end
    end
  end

  // SLOT SETTINGS
  // Sampled with the mailbox at the slot's first beat.
  logic signed [ ESUM_W-1:0] slot_esum_r;
  logic                      slot_has_error_r;
  logic                      slot_enable_r;
  logic                      slot_track_r;
  logic signed [CFREQ_W-1:0] slot_freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_enable_r <= 1'b0;
    end else if (swap) begin
      slot_enable_r <= i_loopctl[swap_chan[CH_W-1:0]].carrier_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (swap) begin
      slot_esum_r      <= esum_r[swap_chan[CH_W-1:0]];
      slot_has_error_r <= (ecount_r[swap_chan[CH_W-1:0]] != '0);
      slot_track_r     <= i_loopctl[swap_chan[CH_W-1:0]].carrier_track;
      slot_freq_r      <= i_live[swap_chan[CH_W-1:0]].carrier_freq;
    end
  end

  // BEAT PIPELINE
  logic [LAT-1:1] stage_valid_r;
  tok_t [LAT-1:1] stage_tok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[LAT-2:1], i_tok_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_tok_r <= {stage_tok_r[LAT-2:1], i_tok};
  end

  // LOOP FILTER
  // Cycle 1 scales the slot's summed error, cycle 2 steps the phase and the
  // frequency integrator of the working set.
  loop_gain_t                   gain;
  logic signed [ESUM_W+4+8-1:0] weighted_p;
  logic signed [ESUM_W+4+8-1:0] weighted_i;
  logic signed [   PHASE_W-1:0] phase_step_r;
  logic signed [    FREQ_W-1:0] freq_step_r;
  logic                         loop_step2_r;

  assign gain       = slot_track_r ? GAIN_TRK : GAIN_ACQ;
  assign weighted_p = (ESUM_W + 12)'(slot_esum_r) * $signed({1'b0, gain.kp_mantissa}) <<< 8;
  assign weighted_i = (ESUM_W + 12)'(slot_esum_r) * $signed({1'b0, gain.ki_mantissa}) <<< 8;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_step2_r <= 1'b0;
    end else begin
      loop_step2_r <= stage_valid_r[1] && stage_tok_r[1].hdr.first && slot_enable_r && slot_has_error_r;
    end
  end

  always_ff @(posedge i_clk) begin
    phase_step_r <= PHASE_W'(weighted_p >>> gain.kp_shift);
    freq_step_r  <= FREQ_W'(weighted_i >>> gain.ki_shift);
  end

  // NCO
  // Cycle 3 reads the phase of this sample and advances it for the next one.
  derot_ctx_t                stepped;
  logic signed [   FREQ_W:0] freq_sum;
  logic        [PHASE_W-1:0] advance;
  logic                      sample3;
  logic        [INDEX_W-1:0] index;

  assign sample3 = stage_valid_r[3] && stage_tok_r[3].data_valid;

  always_comb begin
    freq_sum = (FREQ_W + 1)'(work.freq) + (FREQ_W + 1)'(freq_step_r);
    stepped  = work;
    if (loop_step2_r) begin
      stepped.phase = work.phase + phase_step_r;
      if (freq_sum > FREQ_MAX) begin
        stepped.freq = FREQ_W'(FREQ_MAX);
      end else if (freq_sum < FREQ_MIN) begin
        stepped.freq = FREQ_W'(FREQ_MIN);
      end else begin
        stepped.freq = FREQ_W'(freq_sum);
      end
    end
    advance = slot_freq_r;
    if (slot_enable_r) begin
      advance = slot_freq_r + PHASE_W'(work.freq >>> (FREQ_W - PHASE_W));
    end
    if (sample3) begin
      stepped.phase = work.phase + advance;
    end
  end

  assign work_we = loop_step2_r || sample3;
  assign work_d  = stepped;

  // TABLE
  logic signed [TRIG_W-1:0] cos_r;
  logic signed [TRIG_W-1:0] sin_r;

  // round to the nearest table step
  assign index = INDEX_W'((work.phase + PHASE_W'(1 << (PHASE_W - INDEX_W - 1))) >> (PHASE_W - INDEX_W));

  logic [INDEX_W-3:0] offset;
  logic signed [TRIG_W-1:0] near;
  logic signed [TRIG_W-1:0] far;

  assign offset = index[INDEX_W-3:0];
  assign near   = SIN_QUARTER[offset];
  assign far    = COS_QUARTER[offset];

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[3]) begin
      case (index[INDEX_W-1-:2])
        2'd0: begin
          cos_r <= far;
          sin_r <= near;
        end
        2'd1: begin
          cos_r <= -near;
          sin_r <= far;
        end
        2'd2: begin
          cos_r <= -far;
          sin_r <= -near;
        end
        default: begin
          cos_r <= near;
          sin_r <= -far;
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

  a_perr_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_perr_valid |-> int'(i_perr_chan) < NUM_CHANNELS)
  else $error("dh_derot: phase error for channel %0d out of range", i_perr_chan);

  a_no_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !retired_open)
  else $error("dh_derot: drain window opened, though the derotator has none");
`endif

  // LOCK DETECTOR
  assign o_lock_valid = 1'b0;
  assign o_lock = '0;

endmodule
