// Signed multiplier split over two cycles at a fixed bit of its second operand.
module dh_interp_mult #(
    parameter int A_W   = 18,
    parameter int B_W   = 18,
    parameter int LOW_W = 8    // low bits of i_b, taken unsigned
) (
    input  logic                      i_clk,
    input  logic signed [    A_W-1:0] i_a,
    input  logic signed [    B_W-1:0] i_b,
    output logic signed [A_W+B_W-1:0] o_p     // i_a x i_b, two cycles later
);

  localparam int P_W = A_W + B_W;
  localparam int HIGH_W = B_W - LOW_W;

  // PARTIAL PRODUCTS
  logic signed [ HIGH_W-1:0] b_high;
  logic signed [   LOW_W:0] b_low;
  logic signed [A_W+HIGH_W-1:0] high_r;
  logic signed [A_W+LOW_W:0] low_r;

  assign b_high = i_b[B_W-1:LOW_W];
  assign b_low  = {1'b0, i_b[LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    high_r <= i_a * b_high;
    low_r  <= i_a * b_low;
  end

  // SUM
  always_ff @(posedge i_clk) begin
    o_p <= (P_W'(high_r) <<< LOW_W) + P_W'(low_r);
  end

endmodule
