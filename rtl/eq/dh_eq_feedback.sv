// Decision-feedback sum and feedback tap update on narrow products.
module dh_eq_feedback
  import dh_pkg::*;
  import dh_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // OLDER TERMS, TAPS 2 .. 8 ON DECISIONS N-2 .. N-8
    input logic                 i_old_valid,
    input tap_t   [FB_TAPS-1:1] i_old_taps,
    input level_t [FB_TAPS-1:1] i_old_dec,    // zero while feedback is off

    // NEWEST TERM, TWO CYCLES LATER
    input logic   i_new_valid,
    input tap_t   i_new_tap,
    input level_t i_new_dec,

    // FEEDBACK SUM, ONE CYCLE AFTER THE NEWEST TERM
    output fb_sum_t o_fb,

    // TAP UPDATE
    input  logic                 i_update_valid,
    input  logic                 i_update_clear,  // write zero instead
    input  tap_t   [FB_TAPS-1:0] i_update_taps,   // in the cycle of o_update_valid
    input  level_t [FB_TAPS-1:0] i_update_dec,    // decisions n-5 .. n-12
    input  err_t                 i_update_err,    // error of symbol n-4, slicer side
    input  logic   [ STEP_W-1:0] i_update_step,
    output logic                 o_update_valid,
    output tap_t   [FB_TAPS-1:0] o_update_taps
);

  localparam int DOT_W = ERR_W + LEVEL_W + 1;  // one part of e conj(d)
  localparam int UPDATE_W = DOT_W + LEVEL_SHIFT;

  typedef logic signed [FB_PROD_W-1:0] fb_prod_t;
  typedef logic signed [FB_SUM_W-1:0] fb_acc_t;
  typedef logic signed [DOT_W-1:0] dot_t;
  typedef logic signed [UPDATE_W-1:0] update_t;
  typedef logic signed [TAP_W:0] step_t;
  typedef logic signed [TAP_W+1:0] wide_t;

  function automatic coef_t coef(logic signed [TAP_W-1:0] tap);
    return coef_t'(tap >>> COEF_SHIFT);
  endfunction

  // Tap at the multipliers times a level, 16 by 5 bits
  function automatic fb_prod_t product(logic signed [TAP_W-1:0] tap,
                                       logic signed [LEVEL_W-1:0] level);
    return coef(tap) * level;
  endfunction

  // Real or imaginary part of the sum of taps 2 .. 8 times their decisions
  function automatic fb_acc_t old_sum(tap_t [FB_TAPS-1:1] taps, level_t [FB_TAPS-1:1] dec,
                                      logic imaginary);
    fb_acc_t sum;
    sum = '0;
    for (int k = 1; k < FB_TAPS; k++) begin
      if (imaginary) begin
        sum = sum + fb_acc_t'(product(taps[k].re, dec[k].im)) +
            fb_acc_t'(product(taps[k].im, dec[k].re));
      end else begin
        sum = sum + fb_acc_t'(product(taps[k].re, dec[k].re)) -
            fb_acc_t'(product(taps[k].im, dec[k].im));
      end
    end
    return sum;
  endfunction

  function automatic dot_t error_product(logic signed [ERR_W-1:0] error,
                                         logic signed [LEVEL_W-1:0] level);
    return error * level;
  endfunction

  function automatic logic signed [TAP_W-1:0] sat_tap(wide_t value);
    if (value > wide_t'((1 << (TAP_W - 1)) - 1)) return TAP_W'((1 << (TAP_W - 1)) - 1);
    if (value < -wide_t'(1 << (TAP_W - 1))) return TAP_W'(-(1 << (TAP_W - 1)));
    return value[TAP_W-1:0];
  endfunction

  // A step beyond the tap range saturates the sum as the unbounded step
  // would, so the adder need only be as wide as a tap.
  function automatic step_t bound_step(update_t value);
    if (value > update_t'((1 << TAP_W) - 1)) return step_t'((1 << TAP_W) - 1);
    if (value < -update_t'(1 << TAP_W)) return step_t'(-(1 << TAP_W));
    return value[TAP_W:0];
  endfunction

  // OLDER TERMS
  // The products are 16 by 5 bits, so the seven terms and their sum fit one
  // stage.
  fb_sum_t old_sum_r;

  always_ff @(posedge i_clk) begin
    if (i_old_valid) begin
      old_sum_r.re <= old_sum(i_old_taps, i_old_dec, 1'b0);
      old_sum_r.im <= old_sum(i_old_taps, i_old_dec, 1'b1);
    end
  end

  // NEWEST TERM
  // The decision of symbol n-1 is made one cycle before this read when the
  // two symbols are back to back, so its term is added last.
  always_ff @(posedge i_clk) begin
    if (i_new_valid) begin
      o_fb.re <= old_sum_r.re + fb_acc_t'(product(
          i_new_tap.re, i_new_dec.re
      )) - fb_acc_t'(product(
          i_new_tap.im, i_new_dec.im
      ));
      o_fb.im <= old_sum_r.im + fb_acc_t'(product(
          i_new_tap.re, i_new_dec.im
      )) + fb_acc_t'(product(
          i_new_tap.im, i_new_dec.re
      ));
    end
  end

  // TAP UPDATE
  // 512 e conj(d) for every tap, then the rounded step of the forward taps
  dot_t [FB_TAPS-1:0] update_re_r;
  dot_t [FB_TAPS-1:0] update_im_r;
  logic               update_clear_r;
  logic [ STEP_W-1:0] update_shift_r;  // step shift less one, taken ahead of the barrel shift

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_update_valid <= 1'b0;
    end else begin
      o_update_valid <= i_update_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_update_valid) begin
      update_clear_r <= i_update_clear;
      update_shift_r <= i_update_step - 1'b1;
      for (int k = 0; k < FB_TAPS; k++) begin
        update_re_r[k] <= (error_product(
            i_update_err.re, i_update_dec[k].re
        ) + error_product(
            i_update_err.im, i_update_dec[k].im
        ));
        update_im_r[k] <= (error_product(
            i_update_err.im, i_update_dec[k].re
        ) - error_product(
            i_update_err.re, i_update_dec[k].im
        ));
      end
    end
  end

  always_comb begin : tap_adders
    update_t half_re;
    update_t half_im;
    update_t step_re;
    update_t step_im;
    for (int k = 0; k < FB_TAPS; k++) begin
      half_re = (update_t'(update_re_r[k]) <<< LEVEL_SHIFT) >>> update_shift_r;
      half_im = (update_t'(update_im_r[k]) <<< LEVEL_SHIFT) >>> update_shift_r;
      step_re = half_re >>> 1;
      step_im = half_im >>> 1;
      o_update_taps[k].re = update_clear_r ? '0 : sat_tap(
          wide_t'(i_update_taps[k].re) + wide_t'(bound_step(step_re)) + wide_t'(half_re[0]));
      o_update_taps[k].im = update_clear_r ? '0 : sat_tap(
          wide_t'(i_update_taps[k].im) + wide_t'(bound_step(step_im)) + wide_t'(half_im[0]));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_new_after_old :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_valid |-> $past(i_old_valid, 2))
  else $error("dh_eq_feedback: newest term without the older terms of its symbol");

  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_update_valid && !i_update_clear |-> i_update_step != '0)
  else $error("dh_eq_feedback: tap update with a step shift of zero");
`endif

endmodule
