// Farrow tap weights and gain-scaled input sample for one input sample.
module dh_interp_weights
  import dh_pkg::*;
  import dh_interp_coef_pkg::*;
  import dh_interp_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,   // at most one in three cycles
    input  logic        [PHASE_W-1:0] i_mu,
    input  cplx_t                     i_x,
    input  logic        [ GAIN_W-1:0] i_gain,
    output logic                      o_valid,   // six cycles after i_valid
    output weight_t     [   TAPS-1:0] o_weight,
    output logic signed [   XR_W-1:0] o_xr_re,
    output logic signed [   XR_W-1:0] o_xr_im
);

  localparam int DEPTH = 6;
  localparam int PROD_W = 2 * U_W;
  localparam int MUL_W = U_W;  // x and the unsigned gain fit in U_W signed bits
  localparam int XR_SHIFT = (SAMPLE_W - 1) + GAIN_W - XR_FRAC;
  localparam int SUM_W = U_W + 20;  // constant products and their sums
  localparam int W_SHIFT = COEF_FRAC + U_FRAC - W_FRAC;

  // STAGE FLAGS
  logic [DEPTH-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[DEPTH-2:0], i_valid};
    end
  end

  assign o_valid = stage_r[DEPTH-1];

  // CENTRED FRACTION
  // u = mu - 1/2 in -1/2 .. 1/2, scaled 2^U_FRAC after dropping the low phase bits
  logic signed [U_W-1:0] u_0;
  assign u_0 = U_W'($signed({~i_mu[PHASE_W-1], i_mu[PHASE_W-2-:U_W-2]}));

  logic signed [U_W-1:0] u_r1;
  logic signed [U_W-1:0] u_r2;
  logic signed [U_W-1:0] u_r3;
  logic signed [U_W-1:0] u2_r2;
  logic signed [U_W-1:0] u2_r3;
  logic signed [U_W-1:0] u3_r3;
  logic signed [U_W-1:0] u4_r3;

  // MULTIPLIERS
  // Stages fall in different cycles of a beat, so the first multiplier takes
  // u^2 and then u^3, and the second the real gain product and then u^4.
  logic signed [MUL_W-1:0] mult0_a;
  logic signed [MUL_W-1:0] mult0_b;
  logic signed [MUL_W-1:0] mult1_a;
  logic signed [MUL_W-1:0] mult1_b;
  logic signed [PROD_W-1:0] mult0_p;
  logic signed [PROD_W-1:0] mult1_p;
  logic signed [PROD_W-1:0] mult2_p;
  logic signed [GAIN_W:0] gain_s;

  assign gain_s  = {1'b0, i_gain};
  assign mult0_a = stage_r[1] ? u2_r2 : u_r1;
  assign mult0_b = stage_r[1] ? u_r2 : u_r1;
  assign mult1_a = stage_r[1] ? u2_r2 : MUL_W'(i_x.re);
  assign mult1_b = stage_r[1] ? u2_r2 : MUL_W'(gain_s);
  assign mult0_p = mult0_a * mult0_b;
  assign mult1_p = mult1_a * mult1_b;
  assign mult2_p = MUL_W'(i_x.im) * MUL_W'(gain_s);

  // POWERS OF U
  // The gain product waits in two registers, each loaded once per beat.
  logic signed [XR_W-1:0] xr_re_r[2];
  logic signed [XR_W-1:0] xr_im_r[2];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      u_r1 <= u_0;
      xr_re_r[0] <= XR_W'(mult1_p >>> XR_SHIFT);
      xr_im_r[0] <= XR_W'(mult2_p >>> XR_SHIFT);
    end
    if (stage_r[0]) begin
      u_r2  <= u_r1;
      u2_r2 <= U_W'(mult0_p >>> U_FRAC);
    end
    if (stage_r[1]) begin
      u_r3  <= u_r2;
      u2_r3 <= u2_r2;
      u3_r3 <= U_W'(mult0_p >>> U_FRAC);
      u4_r3 <= U_W'(mult1_p >>> U_FRAC);
    end
    if (stage_r[2]) begin
      xr_re_r[1] <= xr_re_r[0];
      xr_im_r[1] <= xr_im_r[0];
    end
  end

  // CONSTANT PRODUCTS
  logic signed [SUM_W-1:0] c1u_r [PIECES];
  logic signed [SUM_W-1:0] c2u2_r[PIECES];
  logic signed [SUM_W-1:0] c3u3_r[PIECES];
  logic signed [SUM_W-1:0] c4u4_r[PIECES];
  logic signed [SUM_W-1:0] even_r[PIECES];
  logic signed [SUM_W-1:0] odd_r [PIECES];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PIECES; i++) begin
      if (stage_r[2]) begin
        c1u_r[i]  <= SUM_W'(u_r3) * SUM_W'(C1[i]);
        c2u2_r[i] <= SUM_W'(u2_r3) * SUM_W'(C2[i]);
        c3u3_r[i] <= SUM_W'(u3_r3) * SUM_W'(C3[i]);
        c4u4_r[i] <= SUM_W'(u4_r3) * SUM_W'(C4[i]);
      end
      if (stage_r[3]) begin
        even_r[i] <= (SUM_W'(C0[i]) <<< U_FRAC) + c2u2_r[i] + c4u4_r[i];
        odd_r[i]  <= c1u_r[i] + c3u3_r[i];
      end
    end
  end

  // TAP WEIGHTS
  // Taps 0 .. 4 see the sample mu after their output, taps 5 .. 9 1 - mu before it.
  always_ff @(posedge i_clk) begin
    if (stage_r[4]) begin
      for (int j = 0; j < PIECES; j++) begin
        o_weight[j] <= W_W'((even_r[PIECES-1-j] + odd_r[PIECES-1-j]) >>> W_SHIFT);
        o_weight[PIECES+j] <= W_W'((even_r[j] - odd_r[j]) >>> W_SHIFT);
      end
    end
  end

  assign o_xr_re = xr_re_r[1];
  assign o_xr_im = xr_im_r[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid ##1 !i_valid)
  else $error("dh_interp_weights: samples closer than three cycles");
`endif

endmodule
