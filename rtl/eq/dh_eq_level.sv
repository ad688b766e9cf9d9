// Level detector: the drift of the inner decision error that triggers a self-hold.
module dh_eq_level
  import dh_pkg::*;
  import dh_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SYMBOL, STAGE 17
    input logic                          i_valid,
    input qam_e                          i_order,
    input logic                          i_run,        // LMS after the hand-over, not held
    input logic                          i_held,
    input logic signed [INNER_SUM_W-1:0] i_sum,        // inner error sum q
    input logic signed [LEVEL_SUM_W-1:0] i_level_sum,  // V after the symbol before
    input logic        [NOISE_SUM_W-1:0] i_noise_sum,  // N after the symbol before

    // RESULT, STAGE 21
    output logic                          o_valid,
    output logic signed [LEVEL_SUM_W-1:0] o_level_sum,
    output logic        [NOISE_SUM_W-1:0] o_noise_sum,
    output logic                          o_trigger
);

  localparam int FIRST = 17;
  localparam int LAST = 21;

  // STAGE CONTROL
  logic [  LAST:FIRST+1] valid_r;
  logic [LAST-1:FIRST+1] run_r;
  logic                  held_r;
  qam_e                  order_r [FIRST+1:LAST-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      run_r   <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:FIRST+1], i_valid};
      run_r   <= {run_r[LAST-2:FIRST+1], i_valid && i_run};
    end
  end

  always_ff @(posedge i_clk) begin
    held_r <= i_held;
    order_r[FIRST+1] <= i_order;
    for (int stage = FIRST + 2; stage < LAST; stage++) begin
      order_r[stage] <= order_r[stage-1];
    end
  end

  // INNER ERROR, BOUNDED
  logic signed [LEVEL_Q_W-1:0] q_sat;
  logic signed [LEVEL_Q_W-1:0] q_r;
  logic        [LEVEL_Q_W-2:0] q_abs_r;

  always_comb begin
    if (i_sum > INNER_SUM_W'(LEVEL_Q_MAX)) begin
      q_sat = LEVEL_Q_W'(LEVEL_Q_MAX);
    end else if (i_sum < -INNER_SUM_W'(LEVEL_Q_MAX)) begin
      q_sat = -LEVEL_Q_W'(LEVEL_Q_MAX);
    end else begin
      q_sat = i_sum[LEVEL_Q_W-1:0];
    end
  end

  // AVERAGES
  // V settles within +-16 LEVEL_Q_MAX, so its sum needs no saturation.
  logic signed [LEVEL_SUM_W-1:0] level_read_r;
  logic signed [LEVEL_SUM_W-1:0] level_next_r;
  logic signed [LEVEL_SUM_W-1:0] level_hold_r;
  logic signed [LEVEL_SUM_W-1:0] level_out_r;
  logic        [LEVEL_SUM_W-1:0] level_magnitude_r;
  logic        [NOISE_SUM_W-1:0] noise_read_r;
  logic        [NOISE_SUM_W-1:0] noise_hold_r;
  logic        [NOISE_SUM_W-1:0] noise_next_r;
  logic        [NOISE_SUM_W-1:0] noise_out_r;
  logic                          noise_keep_r;

  always_ff @(posedge i_clk) begin
    q_r          <= q_sat;
    level_read_r <= i_level_sum;
    noise_read_r <= i_noise_sum;
  end

  always_ff @(posedge i_clk) begin
    level_next_r <= level_read_r - (level_read_r >>> LEVEL_AVG_SHIFT) + LEVEL_SUM_W'(q_r);
    q_abs_r      <= q_r[LEVEL_Q_W-1] ? (LEVEL_Q_W - 1)'(-q_r) : q_r[LEVEL_Q_W-2:0];
    noise_hold_r <= noise_read_r;
    noise_keep_r <= held_r;
  end

  always_ff @(posedge i_clk) begin
    level_hold_r <= level_next_r;
    level_magnitude_r <= level_next_r[LEVEL_SUM_W-1] ? LEVEL_SUM_W'(-level_next_r) :
        LEVEL_SUM_W'(level_next_r);
    if (noise_keep_r) begin
      noise_next_r <= noise_hold_r;
    end else begin
      noise_next_r <= noise_hold_r - (noise_hold_r >> NOISE_SHIFT) + NOISE_SUM_W'(q_abs_r);
    end
  end

  // TRIGGER
  // The threshold reads the noise mean after this symbol's own update. A
  // symbol that does not run, and one that triggers, leave V at zero.
  logic [LEVEL_THRESH_W-1:0] noise_term;
  logic                      fire;

  assign noise_term = level_noise(order_r[LAST-1], noise_next_r[NOISE_SUM_W-1:NOISE_SHIFT]);
  assign fire = run_r[LAST-1] && LEVEL_THRESH_W'(level_magnitude_r) > noise_term
      && LEVEL_THRESH_W'(level_magnitude_r) > level_floor(
      order_r[LAST-1]
  );

  always_ff @(posedge i_clk) begin
    o_trigger   <= fire;
    level_out_r <= (run_r[LAST-1] && !fire) ? level_hold_r : '0;
    noise_out_r <= noise_next_r;
  end

  assign o_valid     = valid_r[LAST];
  assign o_level_sum = level_out_r;
  assign o_noise_sum = noise_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic signed [LEVEL_SUM_W:0] level_wide;
  logic        [NOISE_SUM_W:0] noise_wide;

  assign level_wide = (LEVEL_SUM_W + 1)'(level_read_r) - (LEVEL_SUM_W + 1)'(level_read_r >>> LEVEL_AVG_SHIFT)
      + (LEVEL_SUM_W + 1)'(q_r);
  assign noise_wide = (NOISE_SUM_W + 1)'(noise_hold_r) - (NOISE_SUM_W + 1)'(noise_hold_r >> NOISE_SHIFT)
      + (NOISE_SUM_W + 1)'(q_abs_r);

  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[FIRST+1] |-> level_wide[LEVEL_SUM_W] == level_wide[LEVEL_SUM_W-1])
  else $error("dh_eq_level: V out of its range");

  a_noise_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[FIRST+2] |-> !noise_wide[NOISE_SUM_W])
  else $error("dh_eq_level: N out of its range");

  a_trigger_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trigger |-> o_valid && o_level_sum == '0)
  else $error("dh_eq_level: trigger without a running symbol");
`endif

endmodule
