// Table-driven rotation factors stay inside the table's range.
module dh_derot_trig_props #(
    parameter int TRIG_W = 16
) (
    input logic                     i_clk,
    input logic signed [TRIG_W-1:0] i_cos,
    input logic signed [TRIG_W-1:0] i_sin
);

  // ASSERTIONS
  always_ff @(posedge i_clk) begin
    a_cos_in_range : assert (i_cos != {1'b1, {(TRIG_W - 1) {1'b0}}});
    a_sin_in_range : assert (i_sin != {1'b1, {(TRIG_W - 1) {1'b0}}});
  end

endmodule
