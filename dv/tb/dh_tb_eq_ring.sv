// Ring-weighted detector outputs of single symbols, against the note's rules for Q and the modulus test.
module dh_tb_eq_ring;
  import dh_pkg::*;
  import dh_eq_pkg::*;
  import dh_eq_ring_pkg::*;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic z_valid;
  cplx_t z;
  sym_desc_t desc;
  logic [RING_REF_W-1:0] ring_mean;
  /* verilator lint_off UNUSEDSIGNAL */
  logic dec_valid;
  dec_t dec;
  logic [COUNT_W-1:0] dec_count;
  logic signed [LOOP_ERR_W-1:0] loop_err;
  logic signed [LOOP_ERR_W:0] loop_lock;
  quad_t loop_quad;
  logic [RING_Q2_W-1:0] loop_q2;
  logic rot_valid;
  err_t rot_err;
  logic err_valid;
  err_t err;
  logic [POWER_W-1:0] err_power;
  /* verilator lint_on UNUSEDSIGNAL */
  logic loop_valid;
  logic signed [LOOP_ERR_W-1:0] ring_err;
  logic signed [LOOP_ERR_W:0] ring_lock;
  quad_t ring_quad;

  dh_eq_slicer u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_z_valid   (z_valid),
      .i_z         (z),
      .i_desc      (desc),
      .i_ring_mean (ring_mean),
      .o_dec_valid (dec_valid),
      .o_dec       (dec),
      .o_dec_count (dec_count),
      .o_loop_valid(loop_valid),
      .o_loop_err  (loop_err),
      .o_loop_lock (loop_lock),
      .o_loop_quad (loop_quad),
      .o_ring_err  (ring_err),
      .o_ring_lock (ring_lock),
      .o_ring_quad (ring_quad),
      .o_loop_q2   (loop_q2),
      .o_rot_valid (rot_valid),
      .o_rot_err   (rot_err),
      .o_err_valid (err_valid),
      .o_err       (err),
      .o_err_power (err_power)
  );

  // RULES
  // Q_re = clamp(floor((-Kw + 2^5) / 2^6)), Q_im = clamp(floor((-4 Ew + 2^5) / 2^6)),
  // both within +-127, and Ew, Kw and Q zero for a symbol that the modulus test
  // drops or that is held.
  function automatic int ring_q(longint value);
    longint rounded;
    rounded = (value + 32 >= 0) ? (value + 32) / 64 : -((-(value + 32) + 63) / 64);
    return (rounded > 127) ? 127 : (rounded < -127) ? -127 : int'(rounded);
  endfunction

  function automatic bit dropped(cplx_t sample, qam_e order);
    longint power;
    power = longint'(sample.re) * sample.re + longint'(sample.im) * sample.im;
    return power > (longint'(overload_modulus(order)) << (2 * LEVEL_SHIFT));
  endfunction

  // CASES
  // A mean at its top puts a moderate symbol in the innermost ring, whose
  // weight is past_limit, so Kw passes 2^16.
  typedef struct {
    int   re;
    int   im;
    qam_e order;
    int   mean;
    logic held;
  } ring_case_t;

  localparam int CASES = 8;
  ring_case_t cases[CASES];
  int errors = 0;
  int past_limit = 0;
  int cleared = 0;

  initial begin
    cases[0] = '{3000, 0, QAM128, 32767, 1'b0};
    cases[1] = '{-2900, 600, QAM128, 32767, 1'b0};
    cases[2] = '{3000, 1000, QAM128, 5184, 1'b0};
    cases[3] = '{7000, 7000, QAM128, 5184, 1'b0};
    cases[4] = '{-4000, 2500, QAM32, 5184, 1'b0};
    cases[5] = '{1500, 0, QAM32, 32767, 1'b0};
    cases[6] = '{6000, -6000, QAM32, 5184, 1'b0};
    cases[7] = '{3000, 1000, QAM128, 5184, 1'b1};

    z_valid = 1'b0;
    z = '0;
    desc = '0;
    ring_mean = '0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    foreach (cases[k]) begin
      bit clear;
      desc = '0;
      desc.order = cases[k].order;
      desc.eq_mode = EQ_CMA;
      desc.held = cases[k].held;
      ring_mean = RING_REF_W'(cases[k].mean);
      z.re = SAMPLE_W'(cases[k].re);
      z.im = SAMPLE_W'(cases[k].im);
      z_valid = 1'b1;
      @(posedge clk);
      #0.5 z_valid = 1'b0;
      while (!loop_valid) begin
        @(posedge clk);
        #0.5;
      end
      clear = cases[k].held || dropped(z, cases[k].order);
      $display("case %0d: Ew %0d, Kw %0d, Q (%0d, %0d)%s", k, ring_err, ring_lock, ring_quad.re,
               ring_quad.im, clear ? ", dropped or held" : "");
      if (clear) begin
        cleared++;
        if (ring_err != '0 || ring_lock != '0 || ring_quad != '0) begin
          $error("case %0d: Ew, Kw and Q not zero for a dropped or held symbol", k);
          errors++;
        end
      end else begin
        past_limit += int'(ring_lock >= 65536 || ring_lock <= -65536);
        if (int'(ring_quad.re) != ring_q(
                -longint'(ring_lock)
            ) || int'(ring_quad.im) != ring_q(
                -4 * longint'(ring_err)
            )) begin
          $error("case %0d: Q (%0d, %0d), rule gives (%0d, %0d)", k, ring_quad.re, ring_quad.im,
                 ring_q(-longint'(ring_lock)), ring_q(-4 * longint'(ring_err)));
          errors++;
        end
      end
      repeat (8) @(posedge clk);
      #0.5;
    end

    $display("%0d cases, %0d with |Kw| of 2^16 or more, %0d dropped or held", CASES, past_limit,
             cleared);
    if (past_limit == 0 || cleared == 0) begin
      $error("no case reached |Kw| of 2^16 or a dropped symbol");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else $fatal(1, "TEST FAILED: %0d errors", errors);
  end

endmodule
