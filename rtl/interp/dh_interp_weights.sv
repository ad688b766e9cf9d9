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
    output logic                      o_valid,   // WEIGHTS_DEPTH cycles after i_valid
    output weight_t     [   TAPS-1:0] o_weight,
    output logic signed [   XR_W-1:0] o_xr_re,
    output logic signed [   XR_W-1:0] o_xr_im
);

  localparam int DEPTH = WEIGHTS_DEPTH;
  localparam int PROD_W = 2 * U_W;
  localparam int XR_SHIFT = (SAMPLE_W - 1) + GAIN_W - XR_FRAC;
  localparam int SUM_W = U_W + 20;  // constant products and their sums
  localparam int W_SHIFT = COEF_FRAC + U_FRAC - W_FRAC;

  // STAGE FLAGS
  // stage_r[k] is set in cycle k + 1 after i_valid.
  logic [DEPTH-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[DEPTH-2:0], i_valid};
    end
  end

  assign o_valid = stage_r[DEPTH-1];

  // INPUT REGISTERS
  // u = mu - 1/2 in -1/2 .. 1/2, scaled 2^U_FRAC after dropping the low phase bits
  logic signed [U_W-1:0] u_0;
  logic signed [U_W-1:0] gain_0;
  logic signed [U_W-1:0] u_r;
  logic signed [SAMPLE_W-1:0] x_im_r;
  logic signed [U_W-1:0] gain_r;

  assign u_0 = U_W'($signed({~i_mu[PHASE_W-1], i_mu[PHASE_W-2-:U_W-2]}));
  assign gain_0 = U_W'($signed({1'b0, i_gain}));

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      u_r <= u_0;
      x_im_r <= i_x.im;
      gain_r <= gain_0;
    end
  end

  // MULTIPLIERS
  // Samples are three cycles apart, so two multipliers serve the five
  // products. The first takes u^2 and then u^3, the second the real gain
  // product, u^4 and then the imaginary gain product.
  logic signed [U_W-1:0] mult_a_x;
  logic signed [U_W-1:0] mult_a_y;
  logic signed [U_W-1:0] mult_b_x;
  logic signed [U_W-1:0] mult_b_y;
  logic signed [PROD_W-1:0] prod_a_r;
  logic signed [PROD_W-1:0] prod_b_r;
  logic signed [U_W-1:0] u2;

  assign u2 = U_W'(prod_a_r >>> U_FRAC);

  always_comb begin
    mult_a_x = u_0;
    mult_a_y = u_0;
    mult_b_x = U_W'(i_x.re);
    mult_b_y = gain_0;
    if (stage_r[0]) begin
      mult_a_x = u2;
      mult_a_y = u_r;
      mult_b_x = u2;
      mult_b_y = u2;
    end else if (stage_r[1]) begin
      mult_b_x = U_W'(x_im_r);
      mult_b_y = gain_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_a_r <= mult_a_x * mult_a_y;
    prod_b_r <= mult_b_x * mult_b_y;
  end

  // POWERS OF U AND GAIN PRODUCTS
  // The gain products wait until the tap multipliers read them, up to two
  // cycles after the weights appear, so each passes a second register.
  logic signed [ U_W-1:0] u2_r;
  logic signed [XR_W-1:0] xr_re_r[2];
  logic signed [XR_W-1:0] xr_im_r[2];

  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      u2_r <= u2;
      xr_re_r[0] <= XR_W'(prod_b_r >>> XR_SHIFT);
    end
    if (stage_r[2]) begin
      xr_im_r[0] <= XR_W'(prod_b_r >>> XR_SHIFT);
    end
    if (stage_r[3]) begin
      xr_re_r[1] <= xr_re_r[0];
      xr_im_r[1] <= xr_im_r[0];
    end
  end

  // CONSTANT PRODUCTS
  logic signed [  U_W-1:0] u3;
  logic signed [  U_W-1:0] u4;
  logic signed [SUM_W-1:0] c1u_r [PIECES];
  logic signed [SUM_W-1:0] c2u2_r[PIECES];
  logic signed [SUM_W-1:0] c3u3_r[PIECES];
  logic signed [SUM_W-1:0] c4u4_r[PIECES];

  assign u3 = U_W'(prod_a_r >>> U_FRAC);
  assign u4 = U_W'(prod_b_r >>> U_FRAC);

  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      for (int i = 0; i < PIECES; i++) begin
        c1u_r[i]  <= SUM_W'(u_r) * SUM_W'(C1[i]);
        c2u2_r[i] <= SUM_W'(u2_r) * SUM_W'(C2[i]);
        c3u3_r[i] <= SUM_W'(u3) * SUM_W'(C3[i]);
        c4u4_r[i] <= SUM_W'(u4) * SUM_W'(C4[i]);
      end
    end
  end

  // EVEN AND ODD PARTS
  logic signed [SUM_W-1:0] even_r[PIECES];
  logic signed [SUM_W-1:0] odd_r [PIECES];

  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      for (int i = 0; i < PIECES; i++) begin
        even_r[i] <= (SUM_W'(C0[i]) <<< U_FRAC) + c2u2_r[i] + c4u4_r[i];
        odd_r[i]  <= c1u_r[i] + c3u3_r[i];
      end
    end
  end

  // TAP WEIGHTS
  // Taps below PIECES see the sample mu after their output, the others 1 - mu before it.
  always_ff @(posedge i_clk) begin
    if (stage_r[3]) begin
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
