// Fixed wide low-pass on the derotator output for timing acquisition.
module dh_ted_prefilter
  import dh_pkg::*;
  import dh_interp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // DEROTATOR OUTPUT
    input logic i_src_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input tok_t i_src_tok,    // channel and data

    // DETECTOR INPUT
    input logic i_tok_valid,
    input tok_t i_tok,  // channel, for the alignment check
    /* verilator lint_on UNUSEDSIGNAL */
    output cplx_t o_newest,  // derotator sample of the token, in the cycle after i_tok_valid

    // FILTER
    input  logic                    i_front,    // o_newest and i_line hold one sample
    input  cplx_t [PRE_HISTORY-1:0] i_line,     // newest first, from the detector's context
    output cplx_t                   o_filtered  // PRE_LATENCY cycles after i_front
);

  localparam int ALIGN_DEPTH = 4;  // tokens in flight across the matched filter
  localparam int ALIGN_AW = $clog2(ALIGN_DEPTH);
  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int DIFF_W = SAMPLE_W + 2;
  localparam int TERM_W = SAMPLE_W + 4;
  localparam int SUM_W = SAMPLE_W + 5;

  // ALIGNMENT
  // The matched filter passes every token on after a fixed latency, so the
  // derotator's tokens leave this queue in the order and number the detector
  // receives them.
  cplx_t align_data[ALIGN_DEPTH];
  chan_t align_chan[ALIGN_DEPTH];
  logic [ALIGN_AW-1:0] write_ptr_r;
  logic [ALIGN_AW-1:0] read_ptr_r;
  logic [ALIGN_AW:0] level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      level_r     <= '0;
    end else begin
      if (i_src_valid) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (i_tok_valid) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      level_r <= level_r + (ALIGN_AW + 1)'(i_src_valid) - (ALIGN_AW + 1)'(i_tok_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_src_valid) begin
      align_data[write_ptr_r] <= i_src_tok.data;
      align_chan[write_ptr_r] <= i_src_tok.hdr.chan;
    end
    if (i_tok_valid) begin
      o_newest <= align_data[read_ptr_r];
    end
  end

  // PAIR SUMS
  // Taps (-1, 1, -2, 2, 16, 2, -2, 1, -1) / 32 from the newest sample on. Their
  // magnitudes sum to 7/8, so the output never exceeds the input range.
  logic signed [PAIR_W-1:0] outer_re_r;  // x(n) + x(n-8), weight -1
  logic signed [PAIR_W-1:0] outer_im_r;
  logic signed [PAIR_W-1:0] near_re_r;  // x(n-1) + x(n-7), weight 1
  logic signed [PAIR_W-1:0] near_im_r;
  logic signed [PAIR_W-1:0] wide_re_r;  // x(n-2) + x(n-6), weight -2
  logic signed [PAIR_W-1:0] wide_im_r;
  logic signed [PAIR_W-1:0] inner_re_r;  // x(n-3) + x(n-5), weight 2
  logic signed [PAIR_W-1:0] inner_im_r;
  cplx_t centre_r;  // x(n-4), weight 16

  always_ff @(posedge i_clk) begin
    if (i_front) begin
      outer_re_r <= PAIR_W'(o_newest.re) + PAIR_W'(i_line[7].re);
      outer_im_r <= PAIR_W'(o_newest.im) + PAIR_W'(i_line[7].im);
      near_re_r  <= PAIR_W'(i_line[0].re) + PAIR_W'(i_line[6].re);
      near_im_r  <= PAIR_W'(i_line[0].im) + PAIR_W'(i_line[6].im);
      wide_re_r  <= PAIR_W'(i_line[1].re) + PAIR_W'(i_line[5].re);
      wide_im_r  <= PAIR_W'(i_line[1].im) + PAIR_W'(i_line[5].im);
      inner_re_r <= PAIR_W'(i_line[2].re) + PAIR_W'(i_line[4].re);
      inner_im_r <= PAIR_W'(i_line[2].im) + PAIR_W'(i_line[4].im);
      centre_r   <= i_line[3];
    end
  end

  // DIFFERENCES
  logic signed [DIFF_W-1:0] even_re_r;  // inner - wide, weight 2
  logic signed [DIFF_W-1:0] even_im_r;
  logic signed [DIFF_W-1:0] odd_re_r;  // near - outer, weight 1
  logic signed [DIFF_W-1:0] odd_im_r;
  cplx_t centre2_r;

  always_ff @(posedge i_clk) begin
    even_re_r <= DIFF_W'(inner_re_r) - DIFF_W'(wide_re_r);
    even_im_r <= DIFF_W'(inner_im_r) - DIFF_W'(wide_im_r);
    odd_re_r  <= DIFF_W'(near_re_r) - DIFF_W'(outer_re_r);
    odd_im_r  <= DIFF_W'(near_im_r) - DIFF_W'(outer_im_r);
    centre2_r <= centre_r;
  end

  // SIDE TAPS AND ROUNDED CENTRE
  // The centre is taken as 16 x (x(n-4) + 1), which adds the half LSB of the
  // final shift by five without a third operand.
  logic signed [TERM_W-1:0] side_re_r;
  logic signed [TERM_W-1:0] side_im_r;
  logic signed [SAMPLE_W:0] centre_re_r;
  logic signed [SAMPLE_W:0] centre_im_r;

  always_ff @(posedge i_clk) begin
    side_re_r   <= (TERM_W'(even_re_r) <<< 1) + TERM_W'(odd_re_r);
    side_im_r   <= (TERM_W'(even_im_r) <<< 1) + TERM_W'(odd_im_r);
    centre_re_r <= (SAMPLE_W + 1)'(centre2_r.re) + (SAMPLE_W + 1)'(1);
    centre_im_r <= (SAMPLE_W + 1)'(centre2_r.im) + (SAMPLE_W + 1)'(1);
  end

  // OUTPUT
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  assign sum_re = (SUM_W'(centre_re_r) <<< 4) + SUM_W'(side_re_r);
  assign sum_im = (SUM_W'(centre_im_r) <<< 4) + SUM_W'(side_im_r);

  always_ff @(posedge i_clk) begin
    o_filtered.re <= SAMPLE_W'(sum_re >>> 5);
    o_filtered.im <= SAMPLE_W'(sum_im >>> 5);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_align_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_src_valid && !i_tok_valid |-> level_r < (ALIGN_AW + 1)'(ALIGN_DEPTH))
  else $error("dh_ted_prefilter: alignment queue overflow");

  a_align_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_valid |-> level_r != '0)
  else $error("dh_ted_prefilter: detector token without its derotator sample");

  a_align_same_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tok_valid && (level_r != '0) |-> align_chan[read_ptr_r] == i_tok.hdr.chan)
  else
    $error(
        "dh_ted_prefilter: derotator sample of channel %0d for a token of channel %0d",
        align_chan[read_ptr_r],
        i_tok.hdr.chan
    );
`endif

endmodule
