// Output sum, slicer and error terms of the equalizer.
module dh_eq_slicer
  import dh_pkg::*;
  import dh_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // NEWEST FEEDBACK TERM
    input logic                     i_fb_valid,
    input logic signed [COEF_W-1:0] i_fb_tap_re,
    input logic signed [COEF_W-1:0] i_fb_tap_im,
    input level_t                   i_fb_dec,     // zero when feedback is off

    // LANE SUMS
    input tree_t     i_tree,
    input logic      i_sum_valid,  // the sweep's last lane sum is on i_tree
    input sym_desc_t i_desc,

    // DECISION
    output logic               o_dec_valid,
    output dec_t               o_dec,
    output logic [COUNT_W-1:0] o_dec_count,

    // CARRIER PHASE ERROR
    output logic               o_perr_valid,
    output chan_t              o_perr_chan,
    output epoch_t             o_perr_epoch,
    output logic signed [15:0] o_perr,

    // ADAPTATION ERROR
    output logic                   o_err_valid,
    output chan_t                  o_err_chan,
    output logic     [COUNT_W-1:0] o_err_count,
    output eq_mode_e               o_err_mode,
    output err_t                   o_err,

    // DECISION ERROR POWER, IN EVERY MODE
    output logic [POWER_W-1:0] o_err_power
);

  localparam int FIRST = 10;  // stage of the output sum, counted from the sweep's first read
  localparam int LAST = 16;
  localparam int LEVEL7_W = 7;
  localparam int FB_PROD_W = COEF_W + LEVEL_W;
  localparam int SQ_W = 2 * SAMPLE_W;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [ACC_W:0] sum_t;
  typedef logic signed [LEVEL7_W-1:0] level7_t;

  function automatic logic signed [ERR_W-1:0] sat_err(logic signed [SQ_W:0] value);
    if (value > (SQ_W + 1)'(32767)) return 16'sd32767;
    if (value < -(SQ_W + 1)'(32768)) return -16'sd32768;
    return value[ERR_W-1:0];
  endfunction

  function automatic logic signed [LEVEL7_W-1:0] clamp_level(level7_t level,
                                                             logic [LEVEL_W-1:0] limit);
    if (level > $signed({2'b00, limit})) return $signed({2'b00, limit});
    if (level < -$signed({2'b00, limit})) return -$signed({2'b00, limit});
    return level;
  endfunction

  // One's-complement magnitude, which differs from |v| by one LSB below zero.
  function automatic logic [SAMPLE_W-2:0] rough_mag(logic signed [SAMPLE_W-1:0] value);
    return value[SAMPLE_W-2:0] ^ {(SAMPLE_W - 1) {value[SAMPLE_W-1]}};
  endfunction

  // STAGE CONTROL
  logic      [LAST:FIRST] valid_r;
  sym_desc_t              desc_r  [FIRST:LAST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:FIRST], i_sum_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    desc_r[FIRST] <= i_desc;
    for (int stage = FIRST + 1; stage <= LAST; stage++) begin
      desc_r[stage] <= desc_r[stage-1];
    end
  end

  // NEWEST FEEDBACK TERM
  logic signed [FB_PROD_W-1:0] fb_rr_r;
  logic signed [FB_PROD_W-1:0] fb_ii_r;
  logic signed [FB_PROD_W-1:0] fb_ri_r;
  logic signed [FB_PROD_W-1:0] fb_ir_r;
  acc_t                        fb_re_r;
  acc_t                        fb_im_r;

  always_ff @(posedge i_clk) begin
    if (i_fb_valid) begin
      fb_rr_r <= i_fb_tap_re * i_fb_dec.re;
      fb_ii_r <= i_fb_tap_im * i_fb_dec.im;
      fb_ri_r <= i_fb_tap_re * i_fb_dec.im;
      fb_ir_r <= i_fb_tap_im * i_fb_dec.re;
    end
    fb_re_r <= (acc_t'(fb_rr_r) - acc_t'(fb_ii_r)) <<< (LEVEL_SHIFT - PROD_DROP);
    fb_im_r <= (acc_t'(fb_ri_r) + acc_t'(fb_ir_r)) <<< (LEVEL_SHIFT - PROD_DROP);
  end

  // OUTPUT SUM
  // The six lane sums of a sweep are the three product types of taps 0-15
  // and then of taps 16-31, so real = k1 - k3 and imaginary = k1 + k2.
  tree_t [4:0] tree_hist_r;
  acc_t        y_re_r;
  acc_t        y_im_r;
  sum_t        yk_re_r;
  sum_t        yk_im_r;

  always_ff @(posedge i_clk) begin
    tree_hist_r <= {tree_hist_r[3:0], i_tree};
    y_re_r <= acc_t'(tree_hist_r[4]) + acc_t'(tree_hist_r[1]) - acc_t'(tree_hist_r[2])
        - acc_t'(i_tree);
    y_im_r <= acc_t'(tree_hist_r[4]) + acc_t'(tree_hist_r[1]) + acc_t'(tree_hist_r[3])
        + acc_t'(tree_hist_r[0]);
    yk_re_r <= sum_t'(y_re_r) + sum_t'(fb_re_r);
    yk_im_r <= sum_t'(y_im_r) + sum_t'(fb_im_r);
  end

  // SATURATION TO THE SLICER INPUT
  cplx_t slicer_in_r;

  function automatic logic signed [SAMPLE_W-1:0] sat_sample(sum_t value);
    sum_t scaled;
    scaled = value >>> OUT_SHIFT;
    if (scaled > sum_t'(32767)) return 16'sd32767;
    if (scaled < -sum_t'(32768)) return -16'sd32768;
    return scaled[SAMPLE_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (valid_r[11]) begin
      slicer_in_r.re <= sat_sample(yk_re_r);
      slicer_in_r.im <= sat_sample(yk_im_r);
    end
  end

  // DECISION
  qam_e                  slice_order;
  logic    [LEVEL_W-1:0] outer;
  logic    [LEVEL_W-1:0] corner;
  level7_t               square_re;
  level7_t               square_im;
  // The clamped levels fit five bits.
  /* verilator lint_off UNUSEDSIGNAL */
  level7_t               level_re;
  level7_t               level_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  in_corner;

  assign slice_order = desc_r[12].order;
  assign outer = level_limit(slice_order);
  assign corner = corner_limit(slice_order);

  always_comb begin
    square_re = clamp_level({slicer_in_r.re[SAMPLE_W-1:SAMPLE_W-6], 1'b1}, outer);
    square_im = clamp_level({slicer_in_r.im[SAMPLE_W-1:SAMPLE_W-6], 1'b1}, outer);
    in_corner = (square_re > $signed({2'b00, corner}) || square_re < -$signed({2'b00, corner})) &&
        (square_im > $signed({2'b00, corner}) || square_im < -$signed({2'b00, corner}));
    level_re = square_re;
    level_im = square_im;
    if (in_corner) begin
      if (rough_mag(slicer_in_r.re) >= rough_mag(slicer_in_r.im)) begin
        level_im = square_im[LEVEL7_W-1] ? -$signed({2'b00, corner}) : $signed({2'b00, corner});
      end else begin
        level_re = square_re[LEVEL7_W-1] ? -$signed({2'b00, corner}) : $signed({2'b00, corner});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_valid <= 1'b0;
    end else begin
      o_dec_valid <= valid_r[12];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[12]) begin
      o_dec.chan      <= desc_r[12].chan;
      o_dec.epoch     <= desc_r[12].epoch;
      o_dec.slicer_in <= slicer_in_r;
      o_dec.hold      <= 1'b0;
      o_dec.re        <= level_re[LEVEL_W-1:0];
      o_dec.im        <= level_im[LEVEL_W-1:0];
      o_dec_count     <= desc_r[12].count;
    end
  end

  // ERROR MULTIPLIERS
  // Two multipliers serve the constant-modulus error and the lock detector.
  // They square the slicer input in stage 12, square the decision error in
  // stage 14 and scale the slicer input in stage 15. Sweeps are six cycles
  // apart, so no two of these meet.
  logic signed [SAMPLE_W-1:0] mul0_a;
  logic signed [SAMPLE_W-1:0] mul0_b;
  logic signed [SAMPLE_W-1:0] mul1_a;
  logic signed [SAMPLE_W-1:0] mul1_b;
  logic signed [    SQ_W-1:0] mul0_r;
  logic signed [    SQ_W-1:0] mul1_r;
  logic signed [SAMPLE_W-1:0] modulus_err_r;
  err_t                       dd_err_r;

  always_comb begin
    mul0_a = valid_r[14] ? dd_err_r.re : slicer_in_r.re;
    mul1_a = valid_r[14] ? dd_err_r.im : slicer_in_r.im;
    mul0_b = valid_r[12] ? slicer_in_r.re : valid_r[14] ? dd_err_r.re : modulus_err_r;
    mul1_b = valid_r[12] ? slicer_in_r.im : valid_r[14] ? dd_err_r.im : modulus_err_r;
  end

  always_ff @(posedge i_clk) begin
    mul0_r <= mul0_a * mul0_b;
    mul1_r <= mul1_a * mul1_b;
  end

  // DECISION-DIRECTED ERROR, PHASE ERROR, POWER
  // power_r holds the power of the slicer input in stage 14 and that of the
  // decision error in stage 16.
  logic signed [FB_PROD_W+1-1:0] perr_a_r;
  logic signed [FB_PROD_W+1-1:0] perr_b_r;
  logic        [         SQ_W:0] power_r;

  always_ff @(posedge i_clk) begin
    dd_err_r.re <= sat_err(
        (SQ_W + 1)'(o_dec.re) * (SQ_W + 1)'(1 << LEVEL_SHIFT) - (SQ_W + 1)'(o_dec.slicer_in.re)
    );
    dd_err_r.im <= sat_err(
        (SQ_W + 1)'(o_dec.im) * (SQ_W + 1)'(1 << LEVEL_SHIFT) - (SQ_W + 1)'(o_dec.slicer_in.im)
    );
    perr_a_r <= o_dec.slicer_in.im * o_dec.re;
    perr_b_r <= o_dec.slicer_in.re * o_dec.im;
    power_r <= (SQ_W + 1)'($unsigned(mul0_r)) + (SQ_W + 1)'($unsigned(mul1_r));
  end

  // PHASE ERROR OUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_perr_valid <= 1'b0;
    end else begin
      o_perr_valid <= valid_r[14];
    end
  end

  // OVERLOAD
  // A slicer input more than OVERLOAD_ERROR outside the outermost level is
  // taken as an overload, such as a level step that the AGC has not yet
  // followed. Its symbol gives a zero phase error and makes no tap update, so
  // neither loop is thrown by it.
  logic overload;  // from stage 14 until the next decision
  logic overload_r;

  assign overload = dd_err_r.re > ERR_W'(OVERLOAD_ERROR) || dd_err_r.re < -ERR_W'(OVERLOAD_ERROR)
      || dd_err_r.im > ERR_W'(OVERLOAD_ERROR) || dd_err_r.im < -ERR_W'(OVERLOAD_ERROR);

  // FOURTH-POWER PHASE ERROR
  // Until the equalizer runs LMS the phase error is -Im(y^4) / 4, which needs
  // no decision and whose mean is |E s^4| sin(4 theta) for every square and
  // cross order. The 90-degree ambiguity it leaves is taken up by the
  // differential decoding. Every product is NDA_W by NDA_W bits.
  typedef logic signed [NDA_W-1:0] nda_t;
  typedef logic signed [2*NDA_W-1:0] nda_prod_t;

  function automatic nda_t sat_nda(logic signed [2*NDA_W:0] value);
    if (value > (2 * NDA_W + 1)'(2 ** (NDA_W - 1) - 1)) return nda_t'(2 ** (NDA_W - 1) - 1);
    if (value < -(2 * NDA_W + 1)'(2 ** (NDA_W - 1) - 1)) return -nda_t'(2 ** (NDA_W - 1) - 1);
    return value[NDA_W-1:0];
  endfunction

  function automatic nda_t quantize_nda(logic signed [SAMPLE_W-1:0] value, logic [3:0] shift);
    logic signed [SAMPLE_W:0] rounded;
    rounded = ((SAMPLE_W + 1)'(value) + ((SAMPLE_W + 1)'(1) <<< (shift - 4'd1))) >>> shift;
    return sat_nda((2 * NDA_W + 1)'(rounded));
  endfunction

  logic [3:0] nda_shift;
  nda_t nda_re;
  nda_t nda_im;
  nda_prod_t nda_sq_re;
  nda_prod_t nda_sq_im;
  nda_prod_t nda_cross;
  nda_t nda_diff_r;  // Re(y^2), scaled
  nda_t nda_half_r;  // Im(y^2) / 2, scaled
  nda_prod_t nda_err;

  assign nda_shift = nda_input_shift(desc_r[13].order);
  assign nda_re = quantize_nda(o_dec.slicer_in.re, nda_shift);
  assign nda_im = quantize_nda(o_dec.slicer_in.im, nda_shift);
  assign nda_sq_re = nda_re * nda_re;
  assign nda_sq_im = nda_im * nda_im;
  assign nda_cross = nda_re * nda_im;

  always_ff @(posedge i_clk) begin
    nda_diff_r <= sat_nda(
        ((2 * NDA_W + 1)'(nda_sq_re) - (2 * NDA_W + 1)'(nda_sq_im)) >>> NDA_PROD_SHIFT
    );
    nda_half_r <= sat_nda((2 * NDA_W + 1)'(nda_cross) >>> NDA_PROD_SHIFT);
  end

  assign nda_err = -(nda_diff_r * nda_half_r);

  // A symbol that constant modulus drops gives no phase error either.
  logic modulus_overload;

  assign modulus_overload = power_r > ((SQ_W + 1)'(overload_modulus(
      desc_r[14].order
  )) << (2 * LEVEL_SHIFT));

  // The square test above trims the outer points of a rotating
  // constellation, and constant modulus then settles at too high a gain, so
  // constant modulus tests the modulus of the slicer input instead.
  logic modulus_overload_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[14]) begin
      modulus_overload_r <= modulus_overload;
    end
  end

  always_ff @(posedge i_clk) begin
    overload_r   <= overload;
    o_perr_chan  <= desc_r[14].chan;
    o_perr_epoch <= desc_r[14].epoch;
    if (desc_r[14].eq_mode != EQ_LMS) begin
      o_perr <= modulus_overload ? '0 : nda_err;
    end else begin
      o_perr <= overload ? '0 : sat_err((SQ_W + 1)'(perr_a_r - perr_b_r) >>> PERR_SHIFT);
    end
  end

  // CONSTANT-MODULUS ERROR
  logic signed [SQ_W:0] radius_diff;

  assign radius_diff = (SQ_W + 1)'(cma_radius(
      desc_r[14].order
  )) - (SQ_W + 1)'(power_r >> CMA_SQ_SHIFT);

  always_ff @(posedge i_clk) begin
    modulus_err_r <= sat_err(radius_diff);
  end

  // ERROR OUT
  err_t cma_err;

  function automatic logic [POWER_W-1:0] sat_power(logic [SQ_W:0] value);
    logic [SQ_W:0] scaled;
    scaled = value >> POWER_SHIFT;
    if (scaled > (SQ_W + 1)'((1 << POWER_W) - 1)) return '1;
    return scaled[POWER_W-1:0];
  endfunction

  always_comb begin
    cma_err.re = sat_err((SQ_W + 1)'(mul0_r >>> cma_err_shift(desc_r[16].order)));
    cma_err.im = sat_err((SQ_W + 1)'(mul1_r >>> cma_err_shift(desc_r[16].order)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
    end else begin
      o_err_valid <= valid_r[16];
    end
  end

  always_ff @(posedge i_clk) begin
    o_err_chan  <= desc_r[16].chan;
    o_err_count <= desc_r[16].count;
    o_err_mode  <= desc_r[16].eq_mode;
    o_err_power <= sat_power(power_r);
    case (desc_r[16].eq_mode)
      EQ_CMA:  o_err <= modulus_overload_r ? '0 : cma_err;
      EQ_LMS:  o_err <= overload_r ? '0 : dd_err_r;
      default: o_err <= '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_symbol_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sum_valid |-> !(|valid_r[FIRST+4:FIRST]))
  else $error("dh_eq_slicer: two output sums within five cycles");

  a_multiplier_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {valid_r[12], valid_r[14], valid_r[15]}
  ))
  else $error("dh_eq_slicer: two uses of the error multipliers in one cycle");

  a_fb_before_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_valid |-> $past(i_fb_valid))
  else $error("dh_eq_slicer: output sum without its feedback term");

  a_perr_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_perr_valid |-> o_perr_chan == $past(
      o_dec.chan, 2
  ) && o_perr_epoch == $past(
      o_dec.epoch, 2
  ))
  else $error("dh_eq_slicer: phase error tagged with another symbol than its decision");
`endif

endmodule
