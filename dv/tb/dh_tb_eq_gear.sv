// Phase loop gear, lock figure and frequency at the exact enter and exit thresholds of every order.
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
  // a threshold of the order or one below it.
  typedef struct {
    int   figure;
    logic narrow;
    logic expected;
  } gear_case_t;

  localparam int CASES = 8;
  localparam int FREQ_START = 1000003;  // f and its average ahead of each case
  localparam int FREQ_AVG_START = -500001;
  localparam qam_e ORDERS[5] = '{QAM16, QAM32, QAM64, QAM128, QAM256};
  gear_case_t cases[CASES];
  int errors = 0;
  int enter;
  int exit_threshold;
  int freq_avg;
  int freq;

  initial begin
    valid = 1'b0;
    err = '0;
    lock = '0;
    quad = '0;
    q2 = '0;
    desc = '0;
    desc.eq_mode = EQ_CMA;
    set = '0;
    set.run = 1'b1;
    state = '0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    foreach (ORDERS[o]) begin
      desc.order = ORDERS[o];
      enter = int'(gear_enter(ORDERS[o]));
      exit_threshold = int'(gear_exit(ORDERS[o]));
      cases[0] = '{exit_threshold - 1, 1'b1, 1'b0};
      cases[1] = '{exit_threshold, 1'b1, 1'b1};
      cases[2] = '{exit_threshold, 1'b0, 1'b0};
      cases[3] = '{exit_threshold + 1, 1'b1, 1'b1};
      cases[4] = '{enter - 1, 1'b0, 1'b0};
      cases[5] = '{enter, 1'b0, 1'b1};
      cases[6] = '{enter - 1, 1'b1, 1'b1};
      cases[7] = '{enter + 1, 1'b0, 1'b1};

      foreach (cases[k]) begin
        for (int cycle = 0; cycle < 4; cycle++) begin
          state[cycle].phase_avg = PHASE_AVG_W'(cases[k].figure);
          state[cycle].narrow = cases[k].narrow;
          state[cycle].freq = FREQ_W'(FREQ_START);
          state[cycle].freq_avg = FREQ_W'(FREQ_AVG_START);
        end
        lock  = (LOOP_ERR_W + 1)'(cases[k].figure >>> PHASE_AVG_SHIFT);
        valid = 1'b1;
        @(posedge clk);
        #0.5 valid = 1'b0;
        while (!write_valid) begin
          @(posedge clk);
          #0.5;
        end

        // The loop error and the fourth power are zero, so f is unchanged,
        // its average moves by 2^-8 of the difference in the wide gear, and
        // a switch to narrow loads the average.
        freq_avg = cases[k].narrow ? FREQ_AVG_START :
            FREQ_AVG_START + ((FREQ_START - FREQ_AVG_START) >>> FREQ_AVG_SHIFT);
        freq = (!cases[k].narrow && cases[k].expected) ? freq_avg : FREQ_START;
        if (new_state.phase_avg != PHASE_AVG_W'(cases[k].figure) ||
            new_state.narrow != cases[k].expected) begin
          $error("%s case %0d: figure %0d, gear %0b from %0b, expected figure %0d and gear %0b",
                 ORDERS[o].name(), k, new_state.phase_avg, new_state.narrow, cases[k].narrow,
                 cases[k].figure, cases[k].expected);
          errors++;
        end
        if (int'(new_state.freq) != freq || int'(new_state.freq_avg) != freq_avg) begin
          $error("%s case %0d: f %0d and average %0d, expected %0d and %0d", ORDERS[o].name(), k,
                 new_state.freq, new_state.freq_avg, freq, freq_avg);
          errors++;
        end
        repeat (8) @(posedge clk);
        #0.5;
      end
    end

    $display("%0d gear cases at each of 5 orders", CASES);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else $fatal(1, "TEST FAILED: %0d errors", errors);
  end

endmodule
