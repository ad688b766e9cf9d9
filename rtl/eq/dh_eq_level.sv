// Decision-directed level detector: a held restore for an amplitude error that no flagged token announced.
module dh_eq_level
  import dh_pkg::*;
  import dh_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SYMBOL, STAGE 16
    input logic               i_valid,
    input qam_e               i_order,
    input logic [POWER_W-1:0] i_figure,  // decision error figure F before the symbol
    input logic [       15:0] i_enter,   // the channel's eq_enter

    // SYMBOL, STAGE 17
    input logic                            i_run,        // LMS after the hand-over, not held
    input logic signed [  INNER_SUM_W-1:0] i_sum,        // inner error sum q
    input logic signed [  LEVEL_SUM_W-1:0] i_level_sum,  // V after the symbol before
    input logic        [  LEVEL_DELAY-1:0] i_triggers,   // trigger ring of the channel
    input logic        [  LEVEL_DELAY-1:0] i_slot,       // one-hot entry of this symbol
    input logic        [LEVEL_SCALE_W-1:0] i_scale,      // threshold scale after the symbol before
    input logic                            i_rise,       // the scale may rise by one

    // RESULT, STAGE 21
    output logic                            o_valid,
    output logic signed [  LEVEL_SUM_W-1:0] o_level_sum,
    output logic        [LEVEL_SCALE_W-1:0] o_scale,
    output logic                            o_trigger
);

  localparam int FIRST = 16;
  localparam int LAST = 21;
  localparam int LEAD_W = LEVEL_SCALE_W - 1;

  // STAGE CONTROL
  logic [LAST:FIRST+1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:FIRST+1], i_valid};
    end
  end

  // FIGURE
  logic [POWER_W-1:0] figure_r;
  qam_e               order_r;
  logic [       15:0] enter_r;

  always_ff @(posedge i_clk) begin
    figure_r <= i_figure;
    order_r  <= i_order;
    enter_r  <= i_enter;
  end

  // SETTLED CHANNEL
  // The detector runs only while the weighted figure would post good, since
  // the restore it starts reads the decisions.
  logic settled_r;

  always_ff @(posedge i_clk) begin
    settled_r <= weigh_figure(figure_r, order_r) < WEIGHTED_W'(enter_r);
  end

  // HALF OCTAVE OF THE FIGURE
  // The leading one of F and the bit below it, 2 j + h.
  logic [LEVEL_SCALE_W-1:0] octave;
  logic [LEVEL_SCALE_W-1:0] octave_r;
  logic [LEVEL_SCALE_W-1:0] scale_r;
  logic                     rise_r;
  qam_e                     scale_order_r;

  always_comb begin
    octave = '0;
    for (int bit_index = 1; bit_index < POWER_W; bit_index++) begin
      if (figure_r[bit_index]) begin
        octave = {LEAD_W'(bit_index), figure_r[bit_index-1]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    octave_r      <= octave;
    scale_r       <= i_scale;
    rise_r        <= i_rise;
    scale_order_r <= order_r;
  end

  // THRESHOLD SCALE
  // The scale follows a falling F at once and a rising one by a half octave
  // every 16 symbols, because an amplitude error itself raises F faster than
  // V grows and would keep the threshold ahead of it.
  logic [LEVEL_SCALE_W-1:0] scale_next_r;
  qam_e                     table_order_r;

  always_ff @(posedge i_clk) begin
    table_order_r <= scale_order_r;
    if (octave_r < scale_r) begin
      scale_next_r <= octave_r;
    end else if (octave_r > scale_r && rise_r) begin
      scale_next_r <= scale_r + 1'b1;
    end else begin
      scale_next_r <= scale_r;
    end
  end

  // THRESHOLDS
  logic [LEVEL_MANTISSA_W-1:0] mantissa;
  logic [  LEVEL_THRESH_W-1:0] noise_r;
  logic [  LEVEL_THRESH_W-1:0] floor_r;
  logic [   LEVEL_SCALE_W-1:0] scale_hold_r;
  logic [   LEVEL_SCALE_W-1:0] scale_out_r;

  assign mantissa = LEVEL_MANTISSA[table_order_r][scale_next_r[1:0]];

  always_ff @(posedge i_clk) begin
    noise_r      <= LEVEL_THRESH_W'(mantissa) << scale_next_r[LEVEL_SCALE_W-1:2];
    floor_r      <= LEVEL_FLOOR[table_order_r];
    scale_hold_r <= scale_next_r;
    scale_out_r  <= scale_hold_r;
  end

  // AVERAGE
  // Three symbols after a trigger wait for the hold with V at zero, so that
  // the error they see before the restore does not trigger again after it.
  logic signed [LEVEL_SUM_W-1:0] sum_sat;
  logic signed [LEVEL_SUM_W-1:0] before_r;
  logic signed [LEVEL_SUM_W-1:0] q_r;
  logic signed [LEVEL_SUM_W-1:0] next_r;
  logic signed [LEVEL_SUM_W-1:0] next_hold_r;
  logic        [LEVEL_SUM_W-1:0] magnitude_r;
  logic        [            3:1] run_r;
  logic                          pending;

  assign pending = (i_triggers & ~i_slot) != '0;

  always_comb begin
    if (i_sum > INNER_SUM_W'(LEVEL_Q_MAX)) begin
      sum_sat = LEVEL_SUM_W'(LEVEL_Q_MAX);
    end else if (i_sum < -INNER_SUM_W'(LEVEL_Q_MAX)) begin
      sum_sat = -LEVEL_SUM_W'(LEVEL_Q_MAX);
    end else begin
      sum_sat = i_sum[LEVEL_SUM_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    before_r    <= i_level_sum;
    q_r         <= sum_sat;
    next_r      <= before_r - (before_r >>> LEVEL_AVG_SHIFT) + q_r;
    next_hold_r <= next_r;
    magnitude_r <= next_r[LEVEL_SUM_W-1] ? LEVEL_SUM_W'(-next_r) : LEVEL_SUM_W'(next_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
    end else begin
      run_r <= {run_r[2], run_r[1] && settled_r, valid_r[FIRST+1] && i_run && !pending};
    end
  end

  // TRIGGER
  // A symbol that does not run, and one that triggers, leave V at zero.
  logic fire;

  assign fire = run_r[3] && LEVEL_THRESH_W'(magnitude_r) > noise_r
      && LEVEL_THRESH_W'(magnitude_r) > floor_r;

  always_ff @(posedge i_clk) begin
    o_trigger   <= fire;
    o_level_sum <= (run_r[3] && !fire) ? next_hold_r : '0;
  end

  assign o_valid = valid_r[LAST];
  assign o_scale = scale_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // V stays within +-(LEVEL_Q_MAX + 1) x 2^LEVEL_AVG_SHIFT - 1, so the sum needs no saturation
  logic signed [LEVEL_SUM_W:0] next_wide;

  assign next_wide = (LEVEL_SUM_W + 1)'(before_r) - (LEVEL_SUM_W + 1)'(before_r >>> LEVEL_AVG_SHIFT)
      + (LEVEL_SUM_W + 1)'(q_r);

  a_sum_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[FIRST+2] |-> next_wide[LEVEL_SUM_W] == next_wide[LEVEL_SUM_W-1])
  else $error("dh_eq_level: average out of its range");

  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[FIRST+1] |-> $onehot(i_slot))
  else $error("dh_eq_level: trigger slot not one-hot");

  a_trigger_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trigger |-> o_valid && o_level_sum == '0)
  else $error("dh_eq_level: trigger without a running symbol");
`endif

endmodule
