// Sixteen filter and sixteen tap-update lanes of the equalizer with their adder tree.
module dh_eq_lanes
  import dh_pkg::*;
  import dh_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // OPERANDS OF ONE READ PHASE
    input logic              i_valid,
    input logic  [      1:0] i_type,   // product of the three-multiplier form
    input cplx_t [LANES-1:0] i_fx,     // filter regressor
    input coef_t [LANES-1:0] i_fw_re,
    input coef_t [LANES-1:0] i_fw_im,
    input cplx_t [LANES-1:0] i_ux,     // update regressor, LMS_DELAY symbols older
    input err_t              i_err,

    // RESULTS
    output logic               o_tree_valid,
    output tree_t              o_tree,
    output logic               o_delta_valid,
    output delta_t [LANES-1:0] o_delta
);

  localparam int GROUPS = LANES / 4;
  localparam int GROUP_W = TERM_W + 2;

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // PIPELINE CONTROL
  logic       a_valid_r;
  logic [1:0] a_type_r;
  logic       p_valid_r;
  logic [1:0] p_type_r;
  logic       group_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r     <= 1'b0;
      p_valid_r     <= 1'b0;
      group_valid_r <= 1'b0;
      o_tree_valid  <= 1'b0;
      o_delta_valid <= 1'b0;
    end else begin
      a_valid_r     <= i_valid;
      p_valid_r     <= a_valid_r;
      group_valid_r <= p_valid_r;
      o_tree_valid  <= group_valid_r;
      o_delta_valid <= p_valid_r && (p_type_r == 2'd2);
    end
  end

  always_ff @(posedge i_clk) begin
    a_type_r <= i_type;
    p_type_r <= a_type_r;
  end

  // PRE-ADDERS
  pre_t [LANES-1:0] filter_a_r;
  pre_t [LANES-1:0] filter_b_r;
  pre_t [LANES-1:0] update_a_r;
  pre_t [LANES-1:0] update_b_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      case (i_type)
        2'd0: begin
          filter_a_r[lane] <= pre_t'(i_fw_re[lane]);
          filter_b_r[lane] <= pre_t'(i_fx[lane].re) + pre_t'(i_fx[lane].im);
          update_a_r[lane] <= pre_t'(i_ux[lane].re);
          update_b_r[lane] <= pre_t'(i_err.re) + pre_t'(i_err.im);
        end
        2'd1: begin
          filter_a_r[lane] <= pre_t'(i_fx[lane].re);
          filter_b_r[lane] <= pre_t'(i_fw_im[lane]) - pre_t'(i_fw_re[lane]);
          update_a_r[lane] <= pre_t'(i_err.re);
          update_b_r[lane] <= pre_t'(i_ux[lane].re) + pre_t'(i_ux[lane].im);
        end
        default: begin
          filter_a_r[lane] <= pre_t'(i_fx[lane].im);
          filter_b_r[lane] <= pre_t'(i_fw_re[lane]) + pre_t'(i_fw_im[lane]);
          update_a_r[lane] <= pre_t'(i_err.im);
          update_b_r[lane] <= pre_t'(i_ux[lane].re) - pre_t'(i_ux[lane].im);
        end
      endcase
    end
  end

  // MULTIPLIERS
  prod_t [LANES-1:0] filter_prod_r;
  prod_t [LANES-1:0] update_prod_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      filter_prod_r[lane] <= filter_a_r[lane] * filter_b_r[lane];
      update_prod_r[lane] <= update_a_r[lane] * update_b_r[lane];
    end
  end

  // ADDER TREE
  // Each stage sums four operands, which synthesis builds as a carry-save
  // row in front of one carry-propagate adder.
  group_t [GROUPS-1:0] group_sum_r;

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      group_sum_r[group] <= group_t'(filter_prod_r[4*group] >>> PROD_DROP)
          + group_t'(filter_prod_r[4*group+1] >>> PROD_DROP)
          + group_t'(filter_prod_r[4*group+2] >>> PROD_DROP)
          + group_t'(filter_prod_r[4*group+3] >>> PROD_DROP);
    end
    o_tree <= tree_t'(group_sum_r[0]) + tree_t'(group_sum_r[1])
        + tree_t'(group_sum_r[2]) + tree_t'(group_sum_r[3]);
  end

  // UPDATE COMBINE
  // The three products arrive in consecutive cycles. The first starts both
  // parts, the second finishes the imaginary part and the third the real part.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (p_valid_r) begin
        case (p_type_r)
          2'd0: begin
            o_delta[lane].re <= DELTA_W'(update_prod_r[lane]);
            o_delta[lane].im <= DELTA_W'(update_prod_r[lane]);
          end
          2'd1: o_delta[lane].im <= o_delta[lane].im - DELTA_W'(update_prod_r[lane]);
          default: o_delta[lane].re <= o_delta[lane].re - DELTA_W'(update_prod_r[lane]);
        endcase
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_type_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_type <= 2'd2)
  else $error("dh_eq_lanes: product type %0d out of range", i_type);

  a_delta_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_delta_valid |-> $past(
      p_valid_r, 3
  ) && $past(
      p_type_r, 3
  ) == 2'd0)
  else $error("dh_eq_lanes: tap update without its product three cycles earlier");
`endif

endmodule
