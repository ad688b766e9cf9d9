// Halfband decimator by 1, 2 or 4 with spectral inversion, shared by all channels.
module dh_decim
  import dh_pkg::*;
  import dh_decim_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [NUM_CHANNELS-1:0] i_restart,
    input mode_t [NUM_CHANNELS-1:0] i_mode,

    input logic i_tok_valid,
    input tok_t i_tok,

    output logic o_tok_valid,
    output tok_t o_tok
);

  localparam int LAT = 5;
  localparam int WORD_W = 64;
  localparam int DRAIN = 2;  // the second-stage push and the partial sums trail the slot
  localparam int CH_W = $clog2(NUM_CHANNELS);

  // CONTEXT STORE
  decim_ctx_t work;
  decim_ctx_t work_d;
  decim_ctx_t retired;
  decim_ctx_t retired_d;
  logic       work_we;
  logic       retired_we;
  logic       retired_open;
  chan_t      work_chan;
  chan_t      retired_chan;
  logic       swap;

  assign swap = i_tok_valid && i_tok.hdr.first;

  dh_ctx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (CTX_W),
      .WORD_W      (WORD_W),
      .DRAIN_CYCLES(DRAIN),
      .RESET_CTX   ('0),
      .MACRO       ("fakeram_256x64")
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

  // BEAT PIPELINE
  // Stage k holds the beat in its k-th cycle after arrival.
  logic [LAT-1:1] stage_valid_r;
  tok_t [LAT-1:1] stage_tok_r;
  decim_e [LAT-1:1] stage_decim_r;
  logic [LAT-1:1] stage_invert_r;
  logic   [LAT-1:1] stage_late_r;  // a swap followed this beat, its trailing writes go to the retired set
  logic [1:0] phase_r;

  dh_beat_pipe #(
      .STAGES(LAT - 1)
  ) u_beat_pipe (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tok_valid),
      .i_tok  (i_tok),
      .o_valid(stage_valid_r),
      .o_tok  (stage_tok_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_late_r <= '0;
    end else begin
      stage_late_r <= {stage_late_r[LAT-2:1] | {(LAT - 2) {swap}}, 1'b0};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_decim_r  <= {stage_decim_r[LAT-2:1], i_mode[i_tok.hdr.chan[CH_W-1:0]].decim};
    stage_invert_r <= {stage_invert_r[LAT-2:1], i_mode[i_tok.hdr.chan[CH_W-1:0]].invert};
    if (stage_valid_r[1]) begin
      phase_r <= work.phase;
    end
  end

  logic sample1;
  logic sample2;
  logic sample3;
  logic sample4;

  assign sample1 = stage_valid_r[1] && stage_tok_r[1].data_valid;
  assign sample2 = stage_valid_r[2] && stage_tok_r[2].data_valid;
  assign sample3 = stage_valid_r[3] && stage_tok_r[3].data_valid;
  assign sample4 = stage_valid_r[4] && stage_tok_r[4].data_valid;

  // Phases count in D = 4 numbering, and D = 2 uses phases 0 and 1
  logic [1:0] phase3;
  logic [1:0] phase4_r;
  logic       is_d4_3;
  logic       is_d4_4;

  assign phase3  = phase_r;
  assign is_d4_3 = (stage_decim_r[3] == DECIM_4);
  assign is_d4_4 = (stage_decim_r[4] == DECIM_4);

  always_ff @(posedge i_clk) begin
    phase4_r <= phase3;
  end

  // OPERAND SELECTION
  // Group g is read from the working set in the beat's cycle g+1, so every
  // read lands before the next swap.
  logic       group_valid;
  logic [1:0] group;
  logic [1:0] group_phase;
  logic       group_d4;
  x1_t        new_sample;

  always_comb begin
    group_valid = 1'b0;
    group       = 2'd0;
    group_phase = phase_r;
    group_d4    = 1'b0;
    if (sample1) begin
      group_valid = 1'b1;
      group       = 2'd0;
      group_phase = work.phase;
      group_d4    = (stage_decim_r[1] == DECIM_4);
    end else if (sample2) begin
      group_valid = 1'b1;
      group       = 2'd1;
      group_d4    = (stage_decim_r[2] == DECIM_4);
    end else if (sample3) begin
      group_valid = 1'b1;
      group       = 2'd2;
      group_d4    = is_d4_3;
    end
  end

  assign new_sample.re = stage_tok_r[1].data.re[X1_W-1:0];
  assign new_sample.im = stage_tok_r[1].data.im[X1_W-1:0];

  lane_op_t [LANES-1:0] lane_op;
  logic signed [OPND_W-1:0] opnd_re[LANES];
  logic signed [OPND_W-1:0] opnd_im[LANES];
  coef_t lane_coef[LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      int k;
      lane_op[l] = sched(group_phase, group, l[0]);
      if (!group_valid || (lane_op[l].stage == OP_HB2 && !group_d4)) begin
        lane_op[l] = NOP;
      end
      k            = int'(lane_op[l].pair) + 1;
      opnd_re[l]   = '0;
      opnd_im[l]   = '0;
      lane_coef[l] = '0;
      case (lane_op[l].stage)
        OP_HB1: begin
          for (int pair = 1; pair <= HB1_PAIRS; pair++) begin
            if (k == pair) begin
              lane_coef[l] = HB1_COEF[pair-1];
              if (pair == HB1_PAIRS) begin
                opnd_re[l] = OPND_W'(new_sample.re) + OPND_W'(work.p1[P1_LEN-1].re);
                opnd_im[l] = OPND_W'(new_sample.im) + OPND_W'(work.p1[P1_LEN-1].im);
              end else begin
                opnd_re[l] = OPND_W'(work.p1[4+pair].re) + OPND_W'(work.p1[5-pair].re);
                opnd_im[l] = OPND_W'(work.p1[4+pair].im) + OPND_W'(work.p1[5-pair].im);
              end
            end
          end
        end
        OP_HB2: begin
          for (int pair = 1; pair <= HB2_PAIRS; pair++) begin
            if (k == pair) begin
              lane_coef[l] = HB2_COEF[pair-1];
              // after the push of phase 1 the line has moved by one entry
              if (group_phase == 2'd2) begin
                opnd_re[l] = OPND_W'(work.p2[8-pair].re) + OPND_W'(work.p2[7+pair].re);
                opnd_im[l] = OPND_W'(work.p2[8-pair].im) + OPND_W'(work.p2[7+pair].im);
              end else if (pair < HB2_PAIRS) begin
                opnd_re[l] = OPND_W'(work.p2[7-pair].re) + OPND_W'(work.p2[6+pair].re);
                opnd_im[l] = OPND_W'(work.p2[7-pair].im) + OPND_W'(work.p2[6+pair].im);
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  // SHARED MULTIPLIERS
  logic signed [OPND_W-1:0] mul_a_re_r  [LANES];
  logic signed [OPND_W-1:0] mul_a_im_r  [LANES];
  coef_t                    mul_b_r     [LANES];
  op_stage_e                mul_stage_r [LANES];
  logic signed [PROD_W-1:0] prod_re_r   [LANES];
  logic signed [PROD_W-1:0] prod_im_r   [LANES];
  op_stage_e                prod_stage_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        mul_stage_r[l]  <= OP_NONE;
        prod_stage_r[l] <= OP_NONE;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        mul_stage_r[l]  <= lane_op[l].stage;
        prod_stage_r[l] <= mul_stage_r[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      mul_a_re_r[l] <= opnd_re[l];
      mul_a_im_r[l] <= opnd_im[l];
      mul_b_r[l]    <= lane_coef[l];
      prod_re_r[l]  <= mul_a_re_r[l] * mul_b_r[l];
      prod_im_r[l]  <= mul_a_im_r[l] * mul_b_r[l];
    end
  end

  // CENTRE TAPS
  logic signed [SUM_W-1:0] centre1_re_r;
  logic signed [SUM_W-1:0] centre1_im_r;
  logic signed [SUM_W-1:0] centre2_re_r;
  logic signed [SUM_W-1:0] centre2_im_r;

  always_ff @(posedge i_clk) begin
    if (sample2) begin
      centre1_re_r <= SUM_W'(work.c1[C1_LEN-1].re) <<< 15;
      centre1_im_r <= SUM_W'(work.c1[C1_LEN-1].im) <<< 15;
      centre2_re_r <= SUM_W'(work.c2[C2_LEN-1].re) <<< 15;
      centre2_im_r <= SUM_W'(work.c2[C2_LEN-1].im) <<< 15;
    end
  end

  // ACCUMULATION
  // Products of group g arrive in the beat's cycle g+3. Odd phases close a
  // first-stage output in cycle 3, phase 3 closes a second-stage output.
  logic signed [SUM_W-1:0] lane_sum1_re;
  logic signed [SUM_W-1:0] lane_sum1_im;
  logic signed [SUM_W-1:0] lane_sum2_re;
  logic signed [SUM_W-1:0] lane_sum2_im;

  always_comb begin
    lane_sum1_re = '0;
    lane_sum1_im = '0;
    lane_sum2_re = '0;
    lane_sum2_im = '0;
    for (int l = 0; l < LANES; l++) begin
      if (prod_stage_r[l] == OP_HB1) begin
        lane_sum1_re += SUM_W'(prod_re_r[l]);
        lane_sum1_im += SUM_W'(prod_im_r[l]);
      end
      if (prod_stage_r[l] == OP_HB2) begin
        lane_sum2_re += SUM_W'(prod_re_r[l]);
        lane_sum2_im += SUM_W'(prod_im_r[l]);
      end
    end
  end

  logic                    close1_3;
  logic                    close2_3;
  logic                    cont2_3;
  logic signed [SUM_W-1:0] base1_re;
  logic signed [SUM_W-1:0] base1_im;
  logic signed [SUM_W-1:0] base2_re;
  logic signed [SUM_W-1:0] base2_im;
  logic signed [SUM_W-1:0] acc1_re_r;
  logic signed [SUM_W-1:0] acc1_im_r;
  logic signed [SUM_W-1:0] acc2_re_r;
  logic signed [SUM_W-1:0] acc2_im_r;
  logic signed [SUM_W-1:0] acc1_re_d;
  logic signed [SUM_W-1:0] acc1_im_d;
  logic signed [SUM_W-1:0] acc2_re_d;
  logic signed [SUM_W-1:0] acc2_im_d;

  assign close1_3 = sample3 && (stage_decim_r[3] != DECIM_1) && phase3[0];
  assign close2_3 = sample3 && is_d4_3 && (phase3 == 2'd3);
  assign cont2_3  = sample3 && is_d4_3 && (phase3 != 2'd0);

  always_comb begin
    base1_re = '0;
    base1_im = '0;
    base2_re = '0;
    base2_im = '0;
    if (close1_3) begin
      base1_re = SUM_W'(work.part1_re) + centre1_re_r;
      base1_im = SUM_W'(work.part1_im) + centre1_im_r;
    end
    if (cont2_3) begin
      base2_re = SUM_W'(work.part2_re);
      base2_im = SUM_W'(work.part2_im);
    end
    if (close2_3) begin
      base2_re = base2_re + centre2_re_r;
      base2_im = base2_im + centre2_im_r;
    end
  end

  always_comb begin
    if (sample3) begin
      acc1_re_d = base1_re + lane_sum1_re;
      acc1_im_d = base1_im + lane_sum1_im;
      acc2_re_d = base2_re + lane_sum2_re;
      acc2_im_d = base2_im + lane_sum2_im;
    end else begin
      acc1_re_d = acc1_re_r + lane_sum1_re;
      acc1_im_d = acc1_im_r + lane_sum1_im;
      acc2_re_d = acc2_re_r + lane_sum2_re;
      acc2_im_d = acc2_im_r + lane_sum2_im;
    end
  end

  always_ff @(posedge i_clk) begin
    acc1_re_r <= acc1_re_d;
    acc1_im_r <= acc1_im_d;
    acc2_re_r <= acc2_re_d;
    acc2_im_r <= acc2_im_d;
  end

  // ROUNDING AND INVERSION
  // Negating the first-stage Q sum before rounding gives exactly the result of
  // conjugating the input, because the filter is linear and exact up to here.
  logic signed [SUM_W-1:0] acc1_im_signed;
  logic signed [SUM_W-1:0] stage1_re;
  logic signed [SUM_W-1:0] stage1_im;
  logic signed [SUM_W-1:0] stage2_re;
  logic signed [SUM_W-1:0] stage2_im;
  x2_t                     stage1_out;
  logic                    close1_4;
  logic                    close2_4;

  assign close1_4 = sample4 && (stage_decim_r[4] != DECIM_1) && phase4_r[0];
  assign close2_4 = sample4 && is_d4_4 && (phase4_r == 2'd3);
  assign acc1_im_signed = stage_invert_r[4] ? -acc1_im_r : acc1_im_r;
  assign stage1_re = (acc1_re_r + SUM_W'(1 <<< 13)) >>> 14;
  assign stage1_im = (acc1_im_signed + SUM_W'(1 <<< 13)) >>> 14;
  assign stage2_re = (acc2_re_r + SUM_W'(1 <<< 15)) >>> 16;
  assign stage2_im = (acc2_im_r + SUM_W'(1 <<< 15)) >>> 16;
  assign stage1_out.re = X2_W'(stage1_re);
  assign stage1_out.im = X2_W'(stage1_im);

  // CONTEXT WRITES
  // Cycle 3 pushes the input sample and steps the phase (a write in the swap
  // cycle lands in the outgoing context), cycle 4 pushes a first-stage output
  // into the second stage and cycle 5 stores the partial sums.
  logic             push2_4;
  logic             part1_5;
  logic             part2_5;
  logic             sample5_r;
  logic       [1:0] phase5_r;
  decim_e           decim5_r;
  logic             late5_r;
  decim_ctx_t       upd_src;
  decim_ctx_t       upd;
  logic             upd_we;
  logic             upd_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample5_r <= 1'b0;
    end else begin
      sample5_r <= sample4;
    end
  end

  always_ff @(posedge i_clk) begin
    phase5_r <= phase4_r;
    decim5_r <= stage_decim_r[4];
    late5_r  <= stage_late_r[4];
  end

  logic [1:0] phase_mask3;

  assign push2_4 = close1_4 && is_d4_4;
  assign part1_5 = sample5_r && (decim5_r != DECIM_1) && !phase5_r[0];
  assign part2_5 = sample5_r && (decim5_r == DECIM_4) && (phase5_r != 2'd3);
  assign phase_mask3 = is_d4_3 ? 2'd3 : (stage_decim_r[3] == DECIM_2) ? 2'd1 : 2'd0;

  always_comb begin
    upd_late = 1'b0;
    upd_we   = 1'b0;
    upd_src  = work;
    if (push2_4 || part1_5 || part2_5) begin
      upd_late = push2_4 ? stage_late_r[4] : late5_r;
    end
    if (upd_late) begin
      upd_src = retired;
    end
    upd = upd_src;

    // input sample and phase
    if (sample3) begin
      upd_we = 1'b1;
      upd.phase = (phase3 + 2'd1) & phase_mask3;
      if (stage_decim_r[3] != DECIM_1) begin
        if (phase3[0]) begin
          upd.p1 = {
            work.p1[P1_LEN-2:0],
            x1_t'({stage_tok_r[3].data.re[X1_W-1:0], stage_tok_r[3].data.im[X1_W-1:0]})
          };
        end else begin
          upd.c1 = {
            work.c1[C1_LEN-2:0],
            x1_t'({stage_tok_r[3].data.re[X1_W-1:0], stage_tok_r[3].data.im[X1_W-1:0]})
          };
        end
      end
    end

    // first-stage output into the second stage
    if (push2_4) begin
      upd_we = 1'b1;
      if (phase4_r == 2'd1) begin
        upd.p2 = {upd_src.p2[P2_LEN-2:0], stage1_out};
      end else begin
        upd.c2 = {upd_src.c2[C2_LEN-2:0], stage1_out};
      end
    end

    // partial sums
    if (part1_5) begin
      upd_we = 1'b1;
      upd.part1_re = ACC1_W'(acc1_re_d);
      upd.part1_im = ACC1_W'(acc1_im_d);
    end
    if (part2_5) begin
      upd_we = 1'b1;
      upd.part2_re = ACC2_W'(acc2_re_d);
      upd.part2_im = ACC2_W'(acc2_im_d);
    end
  end

  assign work_we    = upd_we && !upd_late;
  assign work_d     = upd;
  assign retired_we = upd_we && upd_late;
  assign retired_d  = upd;

  // OUTPUT TOKEN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tok_valid <= 1'b0;
    end else begin
      o_tok_valid <= stage_valid_r[LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_tok            <= stage_tok_r[LAT-1];
    o_tok.data       <= '0;
    o_tok.data_valid <= 1'b0;
    if (sample4) begin
      case (stage_decim_r[4])
        DECIM_2: begin
          if (close1_4) begin
            o_tok.data_valid <= 1'b1;
            o_tok.data.re    <= SAMPLE_W'(stage1_out.re);
            o_tok.data.im    <= SAMPLE_W'(stage1_out.im);
          end
        end
        DECIM_4: begin
          if (close2_4) begin
            o_tok.data_valid <= 1'b1;
            o_tok.data.re    <= SAMPLE_W'(stage2_re);
            o_tok.data.im    <= SAMPLE_W'(stage2_im);
          end
        end
        default: begin
          o_tok.data_valid <= 1'b1;
          o_tok.data.re <= stage_tok_r[4].data.re <<< 2;
          o_tok.data.im    <= stage_invert_r[4] ? -(stage_tok_r[4].data.im <<< 2) :
                                                stage_tok_r[4].data.im <<< 2;
        end
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tok_valid |=> !i_tok_valid ##1 !i_tok_valid)
  else $error("dh_decim: tokens closer than one beat");

  a_input_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tok_valid && i_tok.data_valid |->
      $signed(
      i_tok.data.re
  ) >= -(1 <<< (IN_W - 1)) && $signed(
      i_tok.data.re
  ) < (1 <<< (IN_W - 1)) && $signed(
      i_tok.data.im
  ) >= -(1 <<< (IN_W - 1)) && $signed(
      i_tok.data.im
  ) < (1 <<< (IN_W - 1)))
  else $error("dh_decim: input sample wider than %0d bits", IN_W);

  a_work_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample3 |-> work_chan == stage_tok_r[3].hdr.chan)
  else
    $error(
        "dh_decim: sample of channel %0d with channel %0d working",
        stage_tok_r[3].hdr.chan,
        work_chan
    );

  a_retired_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retired_we |-> retired_open)
  else $error("dh_decim: retired set written outside the drain window");

  a_retired_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retired_we && push2_4 |-> retired_chan == stage_tok_r[4].hdr.chan)
  else
    $error(
        "dh_decim: late write of channel %0d into the retired set of channel %0d",
        stage_tok_r[4].hdr.chan,
        retired_chan
    );

  a_partial1_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      part1_5 |-> acc1_re_d == SUM_W'(ACC1_W'(acc1_re_d)) && acc1_im_d == SUM_W'(ACC1_W'(acc1_im_d)))
  else $error("dh_decim: first partial sum overflows %0d bits", ACC1_W);

  a_partial2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      part2_5 |-> acc2_re_d == SUM_W'(ACC2_W'(acc2_re_d)) && acc2_im_d == SUM_W'(ACC2_W'(acc2_im_d)))
  else $error("dh_decim: second partial sum overflows %0d bits", ACC2_W);

  a_stage1_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close1_4 |-> stage1_re == SUM_W'(X2_W'(stage1_re)) && stage1_im == SUM_W'(X2_W'(stage1_im)))
  else $error("dh_decim: first stage output overflows %0d bits", X2_W);

  a_stage2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close2_4 |-> stage2_re == SUM_W'(SAMPLE_W'(stage2_re)) && stage2_im == SUM_W'(SAMPLE_W'(stage2_im)))
  else $error("dh_decim: second stage output overflows %0d bits", SAMPLE_W);
`endif

endmodule
