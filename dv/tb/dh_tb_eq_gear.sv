// Phase loop gear and lock figure at the exact enter and exit thresholds.
module dh_tb_eq_gear;
  import dh_pkg::*;
  import dh_eq_pkg::*;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic valid;
  logic signed [LOOP_ERR_W-1:0] err;
  logic signed [LOOP_ERR_W:0] lock;
  quad_t quad;
  logic [RING_Q2_W-1:0] q2;
  sym_desc_t desc;
  phase_set_t set;
  phase_state_t [3:0] state;
  /* verilator lint_off UNUSEDSIGNAL */
  logic foff_valid;
  chan_t foff_chan;
  epoch_t foff_epoch;
  logic signed [FOFF_W-1:0] foff;
  index_t index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_valid;
  phase_state_t new_state;

  dh_eq_phase u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (valid),
      .i_err        (err),
      .i_lock       (lock),
      .i_quad       (quad),
      .i_ring_err   (err),
      .i_ring_lock  (lock),
      .i_ring_quad  (quad),
      .i_q2         (q2),
      .i_desc       (desc),
      .i_set        (set),
      .i_state      (state),
      .o_foff_valid (foff_valid),
      .o_foff_chan  (foff_chan),
      .o_foff_epoch (foff_epoch),
      .o_foff       (foff),
      .o_write_valid(write_valid),
      .o_state      (new_state),
      .o_index      (index)
  );

  // CASES
  // The lock figure after the update is A - floor(A / 2^10) + L. With
  // L = floor(A / 2^10) it is exactly A, so each case puts the figure on
  // a threshold or one below it. The narrow gear needs carrier_track for
  // 2^SETTLE_W - 1 symbols before, so cases 8 and 9 hold the entry figure
  // with the band-edge loop closed and case 10 one symbol short of that wait.
  typedef struct {
    int   figure;
    logic narrow;
    logic track;
    int   settle;
    logic expected;
  } gear_case_t;

  localparam int CASES = 11;
  localparam int SETTLED = (1 << SETTLE_W) - 1;
  gear_case_t cases[CASES];
  int errors = 0;

  initial begin
    cases[0] = '{GEAR_EXIT - 1, 1'b1, 1'b1, SETTLED, 1'b0};
    cases[1] = '{GEAR_EXIT, 1'b1, 1'b1, SETTLED, 1'b1};
    cases[2] = '{GEAR_EXIT, 1'b0, 1'b1, SETTLED, 1'b0};
    cases[3] = '{GEAR_EXIT + 1, 1'b1, 1'b1, SETTLED, 1'b1};
    cases[4] = '{GEAR_ENTER - 1, 1'b0, 1'b1, SETTLED, 1'b0};
    cases[5] = '{GEAR_ENTER, 1'b0, 1'b1, SETTLED, 1'b1};
    cases[6] = '{GEAR_ENTER - 1, 1'b1, 1'b1, SETTLED, 1'b1};
    cases[7] = '{GEAR_ENTER + 1, 1'b0, 1'b1, SETTLED, 1'b1};
    cases[8] = '{GEAR_ENTER, 1'b0, 1'b0, SETTLED, 1'b0};
    cases[9] = '{GEAR_ENTER, 1'b1, 1'b0, SETTLED, 1'b1};
    cases[10] = '{GEAR_ENTER, 1'b0, 1'b1, SETTLED - 1, 1'b0};

    valid = 1'b0;
    err = '0;
    lock = '0;
    quad = '0;
    q2 = '0;
    desc = '0;
    desc.order = QAM256;
    desc.eq_mode = EQ_CMA;
    set = '0;
    set.run = 1'b1;
    state = '0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    foreach (cases[k]) begin
      for (int cycle = 0; cycle < 4; cycle++) begin
        state[cycle].phase_avg = PHASE_AVG_W'(cases[k].figure);
        state[cycle].narrow = cases[k].narrow;
        state[cycle].settle = SETTLE_W'(cases[k].settle);
      end
      set.offload = cases[k].track;
      lock = (LOOP_ERR_W + 1)'(cases[k].figure >>> PHASE_AVG_SHIFT);
      valid = 1'b1;
      @(posedge clk);
      #0.5 valid = 1'b0;
      while (!write_valid) begin
        @(posedge clk);
        #0.5;
      end
      if (new_state.phase_avg != PHASE_AVG_W'(cases[k].figure) ||
          new_state.narrow != cases[k].expected) begin
        $error(
            "case %0d: figure %0d, gear %0b from %0b with track %0b, expected figure %0d and gear %0b",
            k, new_state.phase_avg, new_state.narrow, cases[k].narrow, cases[k].track,
            cases[k].figure, cases[k].expected);
        errors++;
      end
      repeat (8) @(posedge clk);
      #0.5;
    end

    $display("%0d gear cases", CASES);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else $fatal(1, "TEST FAILED: %0d errors", errors);
  end

endmodule
