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

  // Each constant is split as C = CH x 2^C_SPLIT + CL with 0 <= CL < 2^C_SPLIT,
  // so a constant product is two short shift-and-add trees, summed a cycle later.
  localparam int C_SPLIT = 8;
  localparam int PART_W = U_W + 10;  // either part of a constant product

  function automatic int high_part(int value);
    return value >>> C_SPLIT;
  endfunction

  function automatic int low_part(int value);
    return value - ((value >>> C_SPLIT) <<< C_SPLIT);
  endfunction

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
  logic signed [U_W-1:0] u_r;
  logic signed [U_W-1:0] u_hold_r;
  cplx_t x_r;
  logic signed [U_W-1:0] gain_r;

  assign u_0 = U_W'($signed({~i_mu[PHASE_W-1], i_mu[PHASE_W-2-:U_W-2]}));

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      u_r <= u_0;
      x_r <= i_x;
      gain_r <= U_W'($signed({1'b0, i_gain}));
    end
    if (stage_r[2]) begin
      u_hold_r <= u_r;
    end
  end

  // MULTIPLIERS
  // Two shared multipliers, each split over two cycles. The first takes u^2
  // and then u^3, the second the real and imaginary gain products and then u^4.
  logic signed [U_W-1:0] mult_a_x;
  logic signed [U_W-1:0] mult_a_y;
  logic signed [U_W-1:0] mult_b_x;
  logic signed [U_W-1:0] mult_b_y;
  logic signed [PROD_W-1:0] prod_a;
  logic signed [PROD_W-1:0] prod_b;
  logic signed [U_W-1:0] u2;

  assign u2 = U_W'(prod_a >>> U_FRAC);

  always_comb begin
    mult_a_x = u_r;
    mult_a_y = u_r;
    mult_b_x = U_W'(x_r.re);
    mult_b_y = gain_r;
    if (stage_r[2]) begin
      mult_a_x = u2;
      mult_b_x = u2;
      mult_b_y = u2;
    end else if (stage_r[1]) begin
      mult_b_x = U_W'(x_r.im);
    end
  end

  dh_interp_mult #(
      .A_W(U_W),
      .B_W(U_W)
  ) u_mult_a (
      .i_clk(i_clk),
      .i_a  (mult_a_x),
      .i_b  (mult_a_y),
      .o_p  (prod_a)
  );

  dh_interp_mult #(
      .A_W(U_W),
      .B_W(U_W)
  ) u_mult_b (
      .i_clk(i_clk),
      .i_a  (mult_b_x),
      .i_b  (mult_b_y),
      .o_p  (prod_b)
  );

  // POWERS OF U AND GAIN PRODUCTS
  // The gain products wait until the tap multipliers read them, three cycles
  // after the weights appear, so they pass through a short chain.
  logic signed [ U_W-1:0] u2_r;
  logic signed [XR_W-1:0] xr_re_r[3];
  logic signed [XR_W-1:0] xr_im_r[2];

  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      u2_r <= u2;
      xr_re_r[0] <= XR_W'(prod_b >>> XR_SHIFT);
    end
    if (stage_r[3]) begin
      xr_im_r[0] <= XR_W'(prod_b >>> XR_SHIFT);
    end
    if (stage_r[5]) begin
      xr_re_r[1] <= xr_re_r[0];
    end
    if (stage_r[6]) begin
      xr_re_r[2] <= xr_re_r[1];
      xr_im_r[1] <= xr_im_r[0];
    end
  end

  // CONSTANT PRODUCTS
  logic signed [U_W-1:0] u3;
  logic signed [U_W-1:0] u4;
  logic signed [PART_W-1:0] c1u_r[PIECES][2];
  logic signed [PART_W-1:0] c2u2_r[PIECES][2];
  logic signed [PART_W-1:0] c3u3_r[PIECES][2];
  logic signed [PART_W-1:0] c4u4_r[PIECES][2];

  assign u3 = U_W'(prod_a >>> U_FRAC);
  assign u4 = U_W'(prod_b >>> U_FRAC);

  always_ff @(posedge i_clk) begin
    if (stage_r[4]) begin
      for (int i = 0; i < PIECES; i++) begin
        c1u_r[i][1]  <= PART_W'(u_hold_r) * PART_W'(high_part(C1[i]));
        c1u_r[i][0]  <= PART_W'(u_hold_r) * PART_W'(low_part(C1[i]));
        c2u2_r[i][1] <= PART_W'(u2_r) * PART_W'(high_part(C2[i]));
        c2u2_r[i][0] <= PART_W'(u2_r) * PART_W'(low_part(C2[i]));
        c3u3_r[i][1] <= PART_W'(u3) * PART_W'(high_part(C3[i]));
        c3u3_r[i][0] <= PART_W'(u3) * PART_W'(low_part(C3[i]));
        c4u4_r[i][1] <= PART_W'(u4) * PART_W'(high_part(C4[i]));
        c4u4_r[i][0] <= PART_W'(u4) * PART_W'(low_part(C4[i]));
      end
    end
  end

  // EVEN AND ODD PARTS
  logic signed [SUM_W-1:0] even_r[PIECES];
  logic signed [SUM_W-1:0] odd_r [PIECES];

  always_ff @(posedge i_clk) begin
    if (stage_r[5]) begin
      for (int i = 0; i < PIECES; i++) begin
        even_r[i] <= (SUM_W'(C0[i]) <<< U_FRAC) + (SUM_W'(c2u2_r[i][1]) <<< C_SPLIT) +
            SUM_W'(c2u2_r[i][0]) + (SUM_W'(c4u4_r[i][1]) <<< C_SPLIT) + SUM_W'(c4u4_r[i][0]);
        odd_r[i] <= (SUM_W'(c1u_r[i][1]) <<< C_SPLIT) + SUM_W'(c1u_r[i][0]) +
            (SUM_W'(c3u3_r[i][1]) <<< C_SPLIT) + SUM_W'(c3u3_r[i][0]);
      end
    end
  end

  // TAP WEIGHTS
  // Taps below PIECES see the sample mu after their output, the others 1 - mu before it.
  always_ff @(posedge i_clk) begin
    if (stage_r[6]) begin
      for (int j = 0; j < PIECES; j++) begin
        o_weight[j] <= W_W'((even_r[PIECES-1-j] + odd_r[PIECES-1-j]) >>> W_SHIFT);
        o_weight[PIECES+j] <= W_W'((even_r[j] - odd_r[j]) >>> W_SHIFT);
      end
    end
  end

  assign o_xr_re = xr_re_r[2];
  assign o_xr_im = xr_im_r[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid ##1 !i_valid)
  else $error("dh_interp_weights: samples closer than three cycles");
`endif

endmodule
