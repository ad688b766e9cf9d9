// Slicer gain update: amplitude restore after a level step, tracking and leak toward one.
module dh_eq_gain
  import dh_pkg::*;
  import dh_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // DECISION, STAGE 15
    input logic       i_dec_valid,
    input level_t     i_level,
    input cplx_t      i_slicer_in,
    input qam_e       i_order,
    input gain_step_e i_step,
    input logic       i_bound,      // self-restore, sum bounded
    input logic       i_raise,      // self-restore toward a higher gain

    // TURN PART OF THE SUM, STAGE 17
    input logic signed [TURN_PART_W-1:0] i_turn_corr,

    // GAIN AFTER THE SYMBOL BEFORE, STAGE 18
    input slicer_gain_t i_gain,

    // INNER ERROR SUM, STAGE 17
    output logic signed [INNER_SUM_W-1:0] o_sum,

    // GAIN AFTER THIS SYMBOL, STAGE 21
    output logic         o_valid,
    output slicer_gain_t o_gain
);

  // Stages counted from the first read of the sweep
  localparam int FIRST = 15;
  localparam int READ = 18;
  localparam int LAST = 21;
  localparam int AXIS_W = SAMPLE_W + 2;
  localparam int SUM_W = INNER_SUM_W;
  localparam int CHANGE_W = SUM_W + LEVEL_SHIFT;
  localparam int NEXT_W = CHANGE_W + 2;

  // The error of an inner decision, signed toward the decision's own sign, so
  // a positive sum asks for more gain. At 32-QAM the corner clamp moves an
  // axis to +-3 from beyond its decision region, and such an axis is skipped,
  // because its error measures the clamp and not the gain.
  function automatic logic signed [AXIS_W-1:0] inner_error(
      logic signed [LEVEL_W-1:0] level, logic signed [SAMPLE_W-1:0] sample, qam_e order);
    logic signed [AXIS_W-1:0] error;
    error = (AXIS_W'(level) <<< LEVEL_SHIFT) - AXIS_W'(sample);
    if (level > LEVEL_W'(GAIN_INNER) || level < -LEVEL_W'(GAIN_INNER)) return '0;
    if (order == QAM32 && (error > AXIS_W'(1 << LEVEL_SHIFT) || error < -AXIS_W'(1 << LEVEL_SHIFT)))
      return '0;
    return level[LEVEL_W-1] ? -error : error;
  endfunction

  // A step of 2^-k in level units is 2^(9 - k) gain LSBs per slicer LSB.
  function automatic logic [2:0] step_shift(gain_step_e step);
    case (step)
      GAIN_FAST:  return 3'd6;
      GAIN_SLOW:  return 3'd4;
      GAIN_TRACK: return 3'd3;
      default:    return 3'd0;
    endcase
  endfunction

  // STAGE CONTROL
  logic       [LAST:FIRST+1] valid_r;
  gain_step_e                step_r  [FIRST+1:LAST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:FIRST+1], i_dec_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    step_r[FIRST+1] <= i_step;
    for (int stage = FIRST + 2; stage <= LAST; stage++) begin
      step_r[stage] <= step_r[stage-1];
    end
  end

  // INNER ERRORS
  // A self-restore toward a higher gain skips a level-3 axis that asks for
  // less, since a 5 sent below about -1.9 dB is decided as 3.
  logic signed [     AXIS_W-1:0] error_re_r;
  logic signed [     AXIS_W-1:0] error_im_r;
  logic                          skip_re_r;
  logic                          skip_im_r;
  logic        [FIRST+2:FIRST+1] bound_r;

  always_ff @(posedge i_clk) begin
    error_re_r <= inner_error(i_level.re, i_slicer_in.re, i_order);
    error_im_r <= inner_error(i_level.im, i_slicer_in.im, i_order);
    skip_re_r  <= i_raise && (i_level.re == LEVEL_W'(GAIN_INNER) || i_level.re == -LEVEL_W'(GAIN_INNER));
    skip_im_r  <= i_raise && (i_level.im == LEVEL_W'(GAIN_INNER) || i_level.im == -LEVEL_W'(GAIN_INNER));
    bound_r <= {bound_r[FIRST+1], i_bound};
  end

  // SUM OF THE TWO AXES
  logic signed [SUM_W-1:0] sum_r;
  logic signed [SUM_W-1:0] self_sum_r;

  always_ff @(posedge i_clk) begin
    sum_r <= SUM_W'(error_re_r) + SUM_W'(error_im_r);
    self_sum_r <= ((skip_re_r && error_re_r < 0) ? SUM_W'(0) : SUM_W'(error_re_r))
        + ((skip_im_r && error_im_r < 0) ? SUM_W'(0) : SUM_W'(error_im_r));
  end

  // BOUND OF A SELF-RESTORE
  // Other steps take the sum less the part that the turn of the decisions
  // gives it, as the level detector does. Without it a phase lag on a carrier
  // ramp moves the gain.
  logic signed [SUM_W-1:0] step_sum_r;

  always_ff @(posedge i_clk) begin
    if (!bound_r[FIRST+2]) begin
      step_sum_r <= sum_r - SUM_W'(i_turn_corr);
    end else if (self_sum_r > SUM_W'(SELF_ERROR_LIMIT)) begin
      step_sum_r <= SUM_W'(SELF_ERROR_LIMIT);
    end else if (self_sum_r < -SUM_W'(SELF_ERROR_LIMIT)) begin
      step_sum_r <= -SUM_W'(SELF_ERROR_LIMIT);
    end else begin
      step_sum_r <= self_sum_r;
    end
  end

  // STEP
  logic signed [CHANGE_W-1:0] delta_r;
  logic                       change;

  assign change = step_r[FIRST+3] inside {GAIN_FAST, GAIN_SLOW, GAIN_TRACK};

  always_ff @(posedge i_clk) begin
    delta_r <= change ? CHANGE_W'(step_sum_r) <<< step_shift(step_r[FIRST+3]) : CHANGE_W'(0);
  end

  // LEAK
  // The tracking and the leak let the tap update and the AGC take the
  // correction over, at no more than LEAK_MAX LSBs a symbol so the taps
  // keep up. A gain left within 2^-8 above one stays there.
  localparam int LEAK_W = $clog2(LEAK_MAX + 1) + 1;

  logic signed [NEXT_W-1:0] excess;
  logic signed [NEXT_W-1:0] leak_full;
  logic signed [LEAK_W-1:0] leak_r;
  logic        [GAIN_W-1:0] gain_r;
  logic                     leaking;

  assign excess = $signed(NEXT_W'(i_gain)) - NEXT_W'(GAIN_ONE);
  assign leak_full = excess >>> GAIN_LEAK_SHIFT;
  assign leaking = step_r[READ] inside {GAIN_TRACK, GAIN_LEAK};

  always_ff @(posedge i_clk) begin
    gain_r <= i_gain;
    if (!leaking) begin
      leak_r <= '0;
    end else if (leak_full > NEXT_W'(LEAK_MAX)) begin
      leak_r <= LEAK_W'(LEAK_MAX);
    end else if (leak_full < -NEXT_W'(LEAK_MAX)) begin
      leak_r <= -LEAK_W'(LEAK_MAX);
    end else begin
      leak_r <= leak_full[LEAK_W-1:0];
    end
  end

  // UPDATE
  logic signed [NEXT_W-1:0] next_r;

  always_ff @(posedge i_clk) begin
    next_r <= $signed(NEXT_W'(gain_r)) + NEXT_W'(delta_r) - NEXT_W'(leak_r);
  end

  // CLAMP
  always_ff @(posedge i_clk) begin
    if (next_r > NEXT_W'(GAIN_MAX)) begin
      o_gain <= GAIN_W'(GAIN_MAX);
    end else if (next_r < NEXT_W'(GAIN_MIN)) begin
      o_gain <= GAIN_W'(GAIN_MIN);
    end else begin
      o_gain <= next_r[GAIN_W-1:0];
    end
  end

  assign o_valid = valid_r[LAST];
  assign o_sum   = sum_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_gain_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[READ] |-> i_gain >= GAIN_W'(GAIN_MIN) && i_gain <= GAIN_W'(GAIN_MAX))
  else $error("dh_eq_gain: stored gain out of its range");

  a_gain_written_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_gain >= GAIN_W'(GAIN_MIN) && o_gain <= GAIN_W'(GAIN_MAX))
  else $error("dh_eq_gain: new gain out of its range");
`endif

endmodule
