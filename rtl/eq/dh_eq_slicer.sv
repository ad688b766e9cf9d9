// Slicer, adaptation errors and carrier phase detector of the equalizer.
module dh_eq_slicer
  import dh_pkg::*;
  import dh_eq_pkg::*;
  import dh_eq_ring_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SLICER INPUT
    input logic      i_z_valid,
    input cplx_t     i_z,
    input sym_desc_t i_desc,

    // MEAN |q|^2 OF THE SYMBOL'S PARITY, IN STAGE 15
    input logic [RING_REF_W-1:0] i_ring_mean,

    // DECISION
    output logic               o_dec_valid,
    output dec_t               o_dec,
    output logic [COUNT_W-1:0] o_dec_count,

    // PHASE DETECTOR AND LOCK INPUT
    output logic                         o_loop_valid,
    output logic signed [LOOP_ERR_W-1:0] o_loop_err,
    output logic signed [  LOOP_ERR_W:0] o_loop_lock,
    output quad_t                        o_loop_quad,
    output logic signed [LOOP_ERR_W-1:0] o_ring_err,
    output logic signed [  LOOP_ERR_W:0] o_ring_lock,
    output quad_t                        o_ring_quad,
    output logic        [ RING_Q2_W-1:0] o_loop_q2,

    // TURN OF THE DECISION, zim dre - zre dim, IN STAGE 16
    output logic signed [TURN_IN_W-1:0] o_turn,

    // ERROR TO THE BACK-ROTATION
    output logic o_rot_valid,
    output err_t o_rot_err,

    // ADAPTATION ERROR AND DECISION ERROR POWER, WITH THE BACK-ROTATED ERROR
    output logic               o_err_valid,
    output err_t               o_err,
    output logic [POWER_W-1:0] o_err_power
);

  // Stages counted from the first read of the sweep
  localparam int FIRST = 14;  // slicer input
  localparam int LAST = 20;
  localparam int LEVEL7_W = 7;
  localparam int SQ_W = 2 * SAMPLE_W;
  localparam int NDA_SQ_W = 2 * NDA_W + 3;

  typedef logic signed [LEVEL7_W-1:0] level7_t;

  // ROUNDING AND SATURATION
  // Every operand fits ROUND_W bits, so the rounding offset never overflows.
  localparam int ROUND_W = SQ_W + 1;

  typedef logic signed [ROUND_W-1:0] round_t;

  // Round half up by shift bits, then saturate to width bits, to +-(2^(width-1) - 1) if symmetric
  function automatic round_t round_saturate(round_t value, int width, int shift, logic symmetric);
    round_t rounded;
    round_t high;
    round_t low;
    rounded = (value + round_t'((ROUND_W'(1) << shift) >> 1)) >>> shift;
    high = (round_t'(1) <<< (width - 1)) - round_t'(1);
    low = symmetric ? -high : -high - round_t'(1);
    if (rounded > high) return high;
    if (rounded < low) return low;
    return rounded;
  endfunction

  function automatic logic signed [ERR_W-1:0] sat_err(logic signed [SQ_W:0] value);
    return ERR_W'(round_saturate(round_t'(value), ERR_W, 0, 1'b0));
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
  logic      [LAST:FIRST+1] valid_r;  // valid_r[k] in cycle k
  sym_desc_t                desc_r                            [FIRST+1:LAST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:FIRST+1], i_z_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    desc_r[FIRST+1] <= i_desc;
    for (int stage = FIRST + 2; stage <= LAST; stage++) begin
      desc_r[stage] <= desc_r[stage-1];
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

  assign slice_order = i_desc.order;
  assign outer = level_limit(slice_order);
  assign corner = corner_limit(slice_order);

  always_comb begin
    square_re = clamp_level({i_z.re[SAMPLE_W-1:SAMPLE_W-6], 1'b1}, outer);
    square_im = clamp_level({i_z.im[SAMPLE_W-1:SAMPLE_W-6], 1'b1}, outer);
    in_corner = (square_re > $signed({2'b00, corner}) || square_re < -$signed({2'b00, corner})) &&
        (square_im > $signed({2'b00, corner}) || square_im < -$signed({2'b00, corner}));
    level_re = square_re;
    level_im = square_im;
    if (in_corner) begin
      if (rough_mag(i_z.re) >= rough_mag(i_z.im)) begin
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
      o_dec_valid <= i_z_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_z_valid) begin
      o_dec.chan      <= i_desc.chan;
      o_dec.epoch     <= i_desc.epoch;
      o_dec.slicer_in <= i_z;
      o_dec.hold      <= i_desc.held;
      o_dec.re        <= level_re[LEVEL_W-1:0];
      o_dec.im        <= level_im[LEVEL_W-1:0];
      o_dec_count     <= i_desc.count;
    end
  end

  // ERROR MULTIPLIERS
  // Two multipliers serve the constant-modulus error and the lock detector.
  // They square the slicer input in stage 14, square the decision error in
  // stage 16 and scale the slicer input in stage 17. Sweeps are six cycles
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
    if (i_z_valid) begin
      mul0_a = i_z.re;
      mul1_a = i_z.im;
      mul0_b = i_z.re;
      mul1_b = i_z.im;
    end else if (valid_r[16]) begin
      mul0_a = dd_err_r.re;
      mul1_a = dd_err_r.im;
      mul0_b = dd_err_r.re;
      mul1_b = dd_err_r.im;
    end else begin
      mul0_a = o_dec.slicer_in.re;
      mul1_a = o_dec.slicer_in.im;
      mul0_b = modulus_err_r;
      mul1_b = modulus_err_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mul0_r <= mul0_a * mul0_b;
    mul1_r <= mul1_a * mul1_b;
  end

  // DECISION-DIRECTED ERROR, PHASE ERROR, POWER
  // dd_err_r follows o_dec, which holds from stage 15 to stage 20.
  // power_r holds the power of the slicer input in stage 16 and that of the
  // decision error in stage 18.
  logic signed [FB_PROD_W:0] dd_a_r;
  logic signed [FB_PROD_W:0] dd_b_r;
  logic        [     SQ_W:0] power_r;

  always_ff @(posedge i_clk) begin
    dd_err_r.re <= sat_err(
        (SQ_W + 1)'(o_dec.re) * (SQ_W + 1)'(1 << LEVEL_SHIFT) - (SQ_W + 1)'(o_dec.slicer_in.re)
    );
    dd_err_r.im <= sat_err(
        (SQ_W + 1)'(o_dec.im) * (SQ_W + 1)'(1 << LEVEL_SHIFT) - (SQ_W + 1)'(o_dec.slicer_in.im)
    );
    dd_a_r <= o_dec.slicer_in.im * o_dec.re;
    dd_b_r <= o_dec.slicer_in.re * o_dec.im;
    power_r <= (SQ_W + 1)'($unsigned(mul0_r)) + (SQ_W + 1)'($unsigned(mul1_r));
  end

  // OVERLOAD
  // A slicer input more than OVERLOAD_ERROR outside the outermost level is
  // taken as an overload, such as a level step that the AGC has not yet
  // followed. Its symbol gives no phase-loop error and no tap update.
  logic overload;  // valid in stage 16
  logic overload_r;

  assign overload = dd_err_r.re > ERR_W'(OVERLOAD_ERROR) || dd_err_r.re < -ERR_W'(OVERLOAD_ERROR)
      || dd_err_r.im > ERR_W'(OVERLOAD_ERROR) || dd_err_r.im < -ERR_W'(OVERLOAD_ERROR);

  // FOURTH-POWER DETECTOR
  // -Im(z^4) / 4 needs no decision and its mean is |E s^4| sin(4 theta) at
  // every order. -Re(z^4) measures how well the constellation stands still.
  // Every product is NDA_W by NDA_W bits.
  typedef logic signed [NDA_W-1:0] nda_t;
  typedef logic signed [2*NDA_W-1:0] nda_prod_t;

  function automatic nda_t sat_nda(logic signed [2*NDA_W:0] value);
    return NDA_W'(round_saturate(round_t'(value), NDA_W, 0, 1'b1));
  endfunction

  function automatic nda_t quantize_nda(logic signed [SAMPLE_W-1:0] value, logic [3:0] shift);
    return NDA_W'(round_saturate(round_t'(value), NDA_W, int'(shift), 1'b1));
  endfunction

  logic        [         3:0] nda_shift;
  logic        [         2:0] nda_product;
  nda_t                       nda_re;
  nda_t                       nda_im;
  nda_prod_t                  nda_sq_re;
  nda_prod_t                  nda_sq_im;
  nda_prod_t                  nda_cross;
  nda_t                       nda_diff_r;  // Re(z^2), scaled
  nda_t                       nda_half_r;  // Im(z^2) / 2, scaled
  nda_prod_t                  nda_err;
  nda_prod_t                  nda_half_sq;
  nda_prod_t                  nda_diff_sq;
  logic signed [NDA_SQ_W-1:0] nda_lock;

  assign nda_shift = nda_input_shift(desc_r[15].order);
  assign nda_product = nda_product_shift(desc_r[15].order);
  assign nda_re = quantize_nda(o_dec.slicer_in.re, nda_shift);
  assign nda_im = quantize_nda(o_dec.slicer_in.im, nda_shift);
  assign nda_sq_re = nda_re * nda_re;
  assign nda_sq_im = nda_im * nda_im;
  assign nda_cross = nda_re * nda_im;

  always_ff @(posedge i_clk) begin
    nda_diff_r <= sat_nda(
        ((2 * NDA_W + 1)'(nda_sq_re) - (2 * NDA_W + 1)'(nda_sq_im)) >>> nda_product
    );
    nda_half_r <= sat_nda((2 * NDA_W + 1)'(nda_cross) >>> nda_product);
  end

  assign nda_err = -(nda_diff_r * nda_half_r);
  assign nda_half_sq = nda_half_r * nda_half_r;
  assign nda_diff_sq = nda_diff_r * nda_diff_r;
  assign nda_lock = (NDA_SQ_W'(nda_half_sq) <<< 2) - NDA_SQ_W'(nda_diff_sq);

  // MODULUS TEST
  // Constant modulus drops a symbol whose modulus is past the order's limit,
  // and so does the fourth-power detector.
  logic modulus_overload;
  logic modulus_overload_r;
  logic nda_take;

  assign modulus_overload = power_r > ((SQ_W + 1)'(overload_modulus(
      desc_r[16].order
  )) << (2 * LEVEL_SHIFT));
  assign nda_take = !modulus_overload;

  // RING BINS
  // The bin of |q|^2 is read against the mean of the symbol's parity: bin b
  // holds 128 |q|^2 >= threshold b x mean. The thresholds times the mean are
  // formed in stage 15 as sums of the shifted mean, and the weights apply as
  // a 3-bit magnitude of shifted terms, so neither needs a multiplier.
  typedef logic [RING_REF_W+8:0] ring_bound_t;
  typedef logic signed [NDA_SQ_W+RING_WEIGHT_POINT+3:0] ring_full_t;

  logic        [ RING_Q2_W-1:0] q2_r;
  ring_bound_t                  bound_r        [RING_BINS_MAX-1];
  logic        [           3:0] ring_bin;
  logic signed [           3:0] ring_mantissa;
  logic        [           4:0] ring_shift;
  ring_full_t                   ring_err_full;
  ring_full_t                   ring_lock_full;
  logic signed [LOOP_ERR_W-1:0] ring_err;
  logic signed [LOOP_ERR_W-1:0] ring_lock;

  function automatic ring_bound_t scale_mean(logic [8:0] threshold, logic [RING_REF_W-1:0] mean);
    ring_bound_t sum;
    sum = '0;
    for (int k = 0; k < 9; k++) begin
      if (threshold[k]) sum = sum + (ring_bound_t'(mean) << k);
    end
    return sum;
  endfunction

  always_ff @(posedge i_clk) begin
    q2_r <= RING_Q2_W'(nda_sq_re) + RING_Q2_W'(nda_sq_im);
    for (int b = 0; b < RING_BINS_MAX - 1; b++) begin
      bound_r[b] <= (desc_r[15].order == QAM32) ? scale_mean(RING32_THRESHOLD[b], i_ring_mean) :
          scale_mean(RING128_THRESHOLD[b], i_ring_mean);
    end
  end

  logic [4:0] bin_last;

  assign bin_last = (desc_r[16].order == QAM32) ? 5'(RING32_BINS - 1) : 5'(RING128_BINS - 1);

  always_comb begin
    ring_bin = '0;
    for (int b = 0; b < RING_BINS_MAX - 1; b++) begin
      if (5'(b) < bin_last && ring_bin == 4'(b)
          && (ring_bound_t'({q2_r, 7'd0}) >= bound_r[b])) begin
        ring_bin = 4'(b + 1);
      end
    end
    if (desc_r[16].order == QAM32) begin
      ring_mantissa = RING32_MANTISSA[ring_bin];
      ring_shift = RING32_SHIFT[ring_bin];
    end else begin
      ring_mantissa = RING128_MANTISSA[ring_bin];
      ring_shift = RING128_SHIFT[ring_bin];
    end
  end

  // Value times the signed mantissa, before the shift
  function automatic ring_full_t weigh(ring_full_t value, logic signed [3:0] mantissa);
    ring_full_t sum;
    logic [2:0] magnitude;
    magnitude = mantissa[3] ? 3'(-mantissa) : mantissa[2:0];
    sum = (magnitude[0] ? value : '0) + (magnitude[1] ? value <<< 1 : '0)
        + (magnitude[2] ? value <<< 2 : '0);
    return mantissa[3] ? -sum : sum;
  endfunction

  assign ring_err_full = (weigh(
      ring_full_t'(nda_err), ring_mantissa
  ) <<< RING_WEIGHT_POINT) >>> ring_shift;
  assign ring_lock_full = (weigh(
      ring_full_t'(nda_lock), ring_mantissa
  ) <<< RING_WEIGHT_POINT) >>> ring_shift;
  assign ring_err = LOOP_ERR_W'(round_saturate(round_t'(ring_err_full), LOOP_ERR_W, 0, 1'b0));
  assign ring_lock = LOOP_ERR_W'(round_saturate(round_t'(ring_lock_full), LOOP_ERR_W, 0, 1'b0));

  always_ff @(posedge i_clk) begin
    if (valid_r[16]) begin
      modulus_overload_r <= modulus_overload;
    end
  end

  // FOURTH POWER FOR THE FREQUENCY TERM
  // Every symbol that passes the modulus test gives z^4 = (u^2 - 4 v^2, 4 u v)
  // to 8 bits. The cross constellations give none, because their fourth
  // moment is weak and the term's self-noise drove the loop off on them.
  logic signed [NDA_SQ_W-1:0] quad_re_full;
  logic signed [NDA_SQ_W-1:0] quad_im_full;
  round_t                     ring_quad_re_full;
  round_t                     ring_quad_im_full;

  function automatic nda_t quantize_quad(logic signed [NDA_SQ_W-1:0] value);
    return NDA_W'(round_saturate(round_t'(value), NDA_W, QUAD_SHIFT, 1'b1));
  endfunction

  assign quad_re_full = -nda_lock;
  assign quad_im_full = -(NDA_SQ_W'(nda_err) <<< 2);
  assign ring_quad_re_full = -round_t'(ring_lock);
  assign ring_quad_im_full = -(round_t'(ring_err) <<< 2);

  // PHASE-LOOP ERROR AND LOCK INPUT
  logic signed [ERR_W-1:0] dd_phase;

  assign dd_phase = sat_err((SQ_W + 1)'(dd_a_r - dd_b_r) >>> PERR_SHIFT);
  assign o_turn   = TURN_IN_W'(dd_a_r) - TURN_IN_W'(dd_b_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_loop_valid <= 1'b0;
    end else begin
      o_loop_valid <= valid_r[16];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[16]) begin
      overload_r <= overload;
      if (modulus_overload || desc_r[16].held || cross_order(desc_r[16].order)) begin
        o_loop_quad <= '0;
      end else begin
        o_loop_quad.re <= quantize_quad(quad_re_full);
        o_loop_quad.im <= quantize_quad(quad_im_full);
      end
      // The phase loop takes these only while the ring is on.
      if (modulus_overload || desc_r[16].held) begin
        o_ring_err  <= '0;
        o_ring_lock <= '0;
        o_ring_quad <= '0;
      end else begin
        o_ring_err <= ring_err;
        o_ring_lock <= (LOOP_ERR_W + 1)'(ring_lock);
        o_ring_quad.re <= NDA_W'(round_saturate(ring_quad_re_full, NDA_W, RING_QUAD_SHIFT, 1'b1));
        o_ring_quad.im <= NDA_W'(round_saturate(ring_quad_im_full, NDA_W, RING_QUAD_SHIFT, 1'b1));
      end
      o_loop_q2 <= q2_r;
      o_loop_lock <= nda_take ? (LOOP_ERR_W + 1)'(nda_lock) <<< nda_order_shift(
          desc_r[16].order
      ) : '0;
      if (desc_r[16].held) begin
        o_loop_err <= '0;
      end else if (desc_r[16].phase_dd) begin
        o_loop_err <= overload ? '0 : LOOP_ERR_W'(dd_phase) <<< order_power_shift(desc_r[16].order);
      end else begin
        o_loop_err <= nda_take ? LOOP_ERR_W'(nda_err) <<< nda_order_shift(desc_r[16].order) : '0;
      end
    end
  end

  // CONSTANT-MODULUS ERROR
  logic signed [SQ_W:0] radius_diff;

  assign radius_diff = (SQ_W + 1)'(cma_radius(
      desc_r[16].order
  )) - (SQ_W + 1)'(power_r >> CMA_SQ_SHIFT);

  always_ff @(posedge i_clk) begin
    modulus_err_r <= sat_err(radius_diff);
  end

  // ERROR ON THE SLICER SIDE
  err_t cma_err;

  function automatic logic [POWER_W-1:0] sat_power(logic [SQ_W:0] value);
    logic [SQ_W:0] scaled;
    scaled = value >> POWER_SHIFT;
    if (scaled > (SQ_W + 1)'((1 << POWER_W) - 1)) return '1;
    return scaled[POWER_W-1:0];
  endfunction

  always_comb begin
    cma_err.re = sat_err((SQ_W + 1)'(mul0_r >>> cma_err_shift(desc_r[18].order)));
    cma_err.im = sat_err((SQ_W + 1)'(mul1_r >>> cma_err_shift(desc_r[18].order)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rot_valid <= 1'b0;
    end else begin
      o_rot_valid <= valid_r[18];
    end
  end

  logic [POWER_W-1:0] power_hold_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[18]) begin
      power_hold_r <= sat_power(power_r);
      if (desc_r[18].held) begin
        o_rot_err <= '0;
      end else begin
        case (desc_r[18].eq_mode)
          EQ_CMA:  o_rot_err <= modulus_overload_r ? '0 : cma_err;
          EQ_LMS:  o_rot_err <= overload_r ? '0 : dd_err_r;
          default: o_rot_err <= '0;
        endcase
      end
    end
  end

  // ERROR OUT, WITH THE BACK-ROTATION
  // Both registers above hold until the next symbol's stage 18, six cycles
  // on, so they serve the context write in stage 21 directly.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
    end else begin
      o_err_valid <= valid_r[20];
    end
  end

  assign o_err = o_rot_err;
  assign o_err_power = power_hold_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_symbol_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_z_valid |-> !(|valid_r[FIRST+5:FIRST+1]))
  else $error("dh_eq_slicer: two slicer inputs within five cycles");

  a_multiplier_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_z_valid, valid_r[16], valid_r[17]}
  ))
  else $error("dh_eq_slicer: two uses of the error multipliers in one cycle");
`endif

endmodule
