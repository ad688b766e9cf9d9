// Output sum, carrier phase rotation with the feedback term, and back-rotation of the error.
module dh_eq_rotator
  import dh_pkg::*;
  import dh_eq_pkg::*;
  import dh_derot_table_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // LANE SUMS
    input tree_t i_tree,
    input logic  i_sum_valid, // the sweep's last lane sum is on i_tree

    // ROTATOR INDEX AND SLICER GAIN, WITH THE LAST LANE SUM
    input logic                      i_index_valid,
    input index_t                    i_index,
    input logic   [GAIN_APPLY_W-1:0] i_gain,

    // FEEDBACK SUM, TWO CYCLES AFTER THE INDEX
    input fb_sum_t i_fb,

    // SLICER INPUT
    output logic  o_z_valid,
    output cplx_t o_z,

    // ERROR ROTATED BACK BY THE SAME PHASE, ITS INDEX READ AGAIN A CYCLE EARLIER
    input  logic   i_back_index_valid,
    input  index_t i_back_index,
    input  logic   i_err_valid,
    input  err_t   i_err,
    output logic   o_err_valid,
    output err_t   o_err
);

  localparam int ROT_PROD_W = SAMPLE_W + TRIG_W;
  localparam int ZSUM_W = ROT_PROD_W + 4;
  localparam int ONE = 1 << (TRIG_W - 2);
  localparam int ROUND = 1 << (TRIG_W - 3);

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [ROT_PROD_W-1:0] rot_prod_t;
  typedef logic signed [ZSUM_W-1:0] zsum_t;

  function automatic logic signed [SAMPLE_W-1:0] sat_sample(logic signed [ZSUM_W-1:0] value);
    if (value > ZSUM_W'(32767)) return 16'sd32767;
    if (value < -ZSUM_W'(32768)) return -16'sd32768;
    return value[SAMPLE_W-1:0];
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] sat_output(acc_t value);
    acc_t scaled;
    scaled = value >>> OUT_SHIFT;
    if (scaled > acc_t'(32767)) return 16'sd32767;
    if (scaled < -acc_t'(32768)) return -16'sd32768;
    return scaled[SAMPLE_W-1:0];
  endfunction

  // Cosine and sine of 2 pi index / 1,024, times 32,767, except that the
  // table's 32,767 at the axes is taken as 32,768, so that a phase of a
  // multiple of 90 degrees rotates exactly.
  function automatic trig_t table_trig(index_t index);
    trig_t trig;
    logic signed [TRIG_W-1:0] near;
    logic signed [TRIG_W-1:0] far;
    near = TRIG_W'(SIN_QUARTER[index[INDEX_W-3:0]]);
    far  = (index[INDEX_W-3:0] == '0) ? TRIG_W'(ONE) : TRIG_W'(COS_QUARTER[index[INDEX_W-3:0]]);
    case (index[INDEX_W-1:INDEX_W-2])
      2'd0: begin
        trig.cos = far;
        trig.sin = near;
      end
      2'd1: begin
        trig.cos = -near;
        trig.sin = far;
      end
      2'd2: begin
        trig.cos = -far;
        trig.sin = -near;
      end
      default: begin
        trig.cos = near;
        trig.sin = -far;
      end
    endcase
    return trig;
  endfunction

  // STAGE CONTROL
  logic sum_valid_r;
  logic out_valid_r;
  logic prod_valid_r;
  logic zsum_valid_r;
  logic back_prod_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r       <= 1'b0;
      out_valid_r       <= 1'b0;
      prod_valid_r      <= 1'b0;
      zsum_valid_r      <= 1'b0;
      o_z_valid         <= 1'b0;
      back_prod_valid_r <= 1'b0;
      o_err_valid       <= 1'b0;
    end else begin
      sum_valid_r       <= i_sum_valid;
      out_valid_r       <= sum_valid_r;
      prod_valid_r      <= out_valid_r;
      zsum_valid_r      <= prod_valid_r;
      o_z_valid         <= zsum_valid_r;
      back_prod_valid_r <= i_err_valid;
      o_err_valid       <= back_prod_valid_r;
    end
  end

  // OUTPUT SUM
  // The six lane sums of a sweep are the three product types of taps 0-15
  // and then of taps 16-31, so real = k1 - k3 and imaginary = k1 + k2.
  tree_t [4:0] tree_hist_r;
  acc_t        y_re_r;
  acc_t        y_im_r;
  cplx_t       y_r;

  always_ff @(posedge i_clk) begin
    tree_hist_r <= {tree_hist_r[3:0], i_tree};
    y_re_r <= acc_t'(tree_hist_r[4]) + acc_t'(tree_hist_r[1]) - acc_t'(tree_hist_r[2])
        - acc_t'(i_tree);
    y_im_r <= acc_t'(tree_hist_r[4]) + acc_t'(tree_hist_r[1]) + acc_t'(tree_hist_r[3])
        + acc_t'(tree_hist_r[0]);
    if (sum_valid_r) begin
      y_r.re <= sat_output(y_re_r);
      y_r.im <= sat_output(y_im_r);
    end
  end

  // TABLE
  // One table serves the rotation and, nine cycles later, the back-rotation
  // of the same symbol. Sweeps start six cycles apart, so the reads never meet.
  trig_t                    trig_r;
  logic  [GAIN_APPLY_W-1:0] gain_r;

  always_ff @(posedge i_clk) begin
    if (i_index_valid) begin
      trig_r <= table_trig(i_index);
      gain_r <= i_gain;
    end else if (i_back_index_valid) begin
      trig_r <= table_trig(i_back_index);
    end
  end

  // SLICER GAIN
  // The rotation takes the table entry times the slicer gain, rounded. The
  // gain stays below two, so the product fits the table's width, and a gain
  // of one leaves the entry exact. The back-rotation takes the bare entry.
  localparam int GAIN_PROD_W = TRIG_W + GAIN_APPLY_W + 1;
  localparam int GAIN_ROUND = 1 << (GAIN_APPLY_W - 3);

  trig_t trig_gain_r;

  function automatic logic signed [TRIG_W-1:0] scale_trig(logic signed [TRIG_W-1:0] value,
                                                          logic [GAIN_APPLY_W-1:0] gain);
    logic signed [GAIN_PROD_W-1:0] product;
    product = GAIN_PROD_W'(value) * $signed({1'b0, gain}) + GAIN_PROD_W'(GAIN_ROUND);
    return TRIG_W'(product >>> (GAIN_APPLY_W - 2));
  endfunction

  always_ff @(posedge i_clk) begin
    trig_gain_r.cos <= scale_trig(trig_r.cos, gain_r);
    trig_gain_r.sin <= scale_trig(trig_r.sin, gain_r);
  end

  // MULTIPLIERS
  // Four products rotate the output sum two cycles after the table read and
  // the error of the same symbol eight cycles later. Sweeps start six
  // cycles apart, so the two uses never meet.
  logic signed [SAMPLE_W-1:0] mul_a_re;
  logic signed [SAMPLE_W-1:0] mul_a_im;
  trig_t                      mul_trig;
  rot_prod_t                  re_cos_r;
  rot_prod_t                  im_sin_r;
  rot_prod_t                  im_cos_r;
  rot_prod_t                  re_sin_r;

  always_comb begin
    if (i_err_valid) begin
      mul_a_re = i_err.re;
      mul_a_im = i_err.im;
      mul_trig = trig_r;
    end else begin
      mul_a_re = y_r.re;
      mul_a_im = y_r.im;
      mul_trig = trig_gain_r;
    end
  end

  always_ff @(posedge i_clk) begin
    re_cos_r <= mul_a_re * mul_trig.cos;
    im_sin_r <= mul_a_im * mul_trig.sin;
    im_cos_r <= mul_a_im * mul_trig.cos;
    re_sin_r <= mul_a_re * mul_trig.sin;
  end

  // SLICER SUM
  // The rotated sum and the feedback term scaled to a sample, rounded once.
  zsum_t zsum_re_r;
  zsum_t zsum_im_r;

  always_ff @(posedge i_clk) begin
    zsum_re_r <= zsum_t'(re_cos_r) + zsum_t'(im_sin_r) + (zsum_t'(i_fb.re) <<< FB_SCALE)
        + zsum_t'(ROUND);
    zsum_im_r <= zsum_t'(im_cos_r) - zsum_t'(re_sin_r) + (zsum_t'(i_fb.im) <<< FB_SCALE)
        + zsum_t'(ROUND);
  end

  always_ff @(posedge i_clk) begin
    if (zsum_valid_r) begin
      o_z.re <= sat_sample(zsum_re_r >>> (TRIG_W - 2));
      o_z.im <= sat_sample(zsum_im_r >>> (TRIG_W - 2));
    end
  end

  // BACK-ROTATION
  always_ff @(posedge i_clk) begin
    if (back_prod_valid_r) begin
      o_err.re <= sat_sample(
          (zsum_t'(re_cos_r) - zsum_t'(im_sin_r) + zsum_t'(ROUND)) >>> (TRIG_W - 2)
      );
      o_err.im <= sat_sample(
          (zsum_t'(im_cos_r) + zsum_t'(re_sin_r) + zsum_t'(ROUND)) >>> (TRIG_W - 2)
      );
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_multiplier_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_err_valid && out_valid_r))
  else $error("dh_eq_rotator: rotation and back-rotation in one cycle");

  a_index_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_valid |-> i_index_valid)
  else $error("dh_eq_rotator: output sum without its rotator index");

  a_back_rotation_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid |-> $past(
      i_back_index_valid
  ))
  else $error("dh_eq_rotator: error without the table entry of its symbol");

  a_table_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_index_valid && i_back_index_valid))
  else $error("dh_eq_rotator: two table reads in one cycle");
`endif

endmodule
