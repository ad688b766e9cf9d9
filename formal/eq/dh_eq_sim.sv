// Random stimulus for the equalizer isolation properties in simulation.
module dh_eq_sim;
  import dh_pkg::*;
  import dh_eq_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int CYCLES = 100_000;
  localparam int REGIME_CYCLES = 6_000;  // loop controls held this long

  logic clk;
  logic rst_n;
  logic [CH_W-1:0] chan;

  logic [NUM_CHANNELS-1:0] a_restart, b_restart, b_restart_own;
  loopctl_t [NUM_CHANNELS-1:0] a_loopctl, b_loopctl, b_loopctl_own;
  mode_t [NUM_CHANNELS-1:0] a_mode, b_mode, b_mode_own;
  tune_t [NUM_CHANNELS-1:0] a_tune, b_tune, b_tune_own;
  logic a_data_valid, b_data_valid, b_data_valid_own;
  logic a_hold, b_hold, b_hold_own;
  epoch_t a_epoch, b_epoch, b_epoch_own;
  cplx_t a_data, b_data, b_data_own;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  dh_eq_harness u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_chan      (chan),
      .a_restart   (a_restart),
      .a_mode      (a_mode),
      .a_loopctl   (a_loopctl),
      .a_tune      (a_tune),
      .a_data_valid(a_data_valid),
      .a_hold      (a_hold),
      .a_epoch     (a_epoch),
      .a_data      (a_data),
      .b_restart   (b_restart),
      .b_mode      (b_mode),
      .b_loopctl   (b_loopctl),
      .b_tune      (b_tune),
      .b_data_valid(b_data_valid),
      .b_hold      (b_hold),
      .b_epoch     (b_epoch),
      .b_data      (b_data)
  );

  // STIMULUS
  // Loop controls change every few thousand cycles, with the phase loop
  // running and offloading most of the time. Samples are random points of
  // 16-QAM near the slicer's scale, and level-step holds are rare.
  int now;
  int posts;
  int holds;

  function automatic loopctl_t new_loopctl();
    loopctl_t loopctl;
    loopctl = loopctl_t'($urandom);
    loopctl.carrier_enable = ($urandom_range(3) != 0);
    loopctl.carrier_track = ($urandom_range(3) != 0);
    loopctl.eq_mode = ($urandom_range(3) == 0) ? EQ_CMA : EQ_LMS;
    return loopctl;
  endfunction

  function automatic mode_t new_mode();
    mode_t mode;
    mode = mode_t'({$urandom, $urandom});
    mode.order = qam_e'($urandom_range(4));
    return mode;
  endfunction

  function automatic tune_t new_tune();
    tune_t tune;
    tune = tune_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    tune.offload_shift = 5'($urandom_range(12, 4));
    return tune;
  endfunction

  function automatic cplx_t point();
    cplx_t value;
    value.re =
        SAMPLE_W'((2 * $signed($urandom_range(3)) - 3) * 512 + $signed($urandom_range(64)) - 32);
    value.im =
        SAMPLE_W'((2 * $signed($urandom_range(3)) - 3) * 512 + $signed($urandom_range(64)) - 32);
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || (now % REGIME_CYCLES == 0)) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        a_loopctl[c] <= new_loopctl();
        a_mode[c] <= new_mode();
        a_tune[c] <= new_tune();
        b_loopctl_own[c] <= new_loopctl();
        b_mode_own[c] <= new_mode();
        b_tune_own[c] <= new_tune();
      end
    end
    now <= rst_n ? now + 1 : 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      a_restart[c] <= ($urandom_range(19_999) == 0);
      b_restart_own[c] <= ($urandom_range(19_999) == 0);
    end
    a_data_valid <= ($urandom_range(7) != 0);
    a_hold <= ($urandom_range(499) == 0);
    a_epoch <= epoch_t'($urandom);
    a_data <= point();
    b_data_valid_own <= ($urandom_range(7) != 0);
    b_hold_own <= ($urandom_range(499) == 0);
    b_epoch_own <= epoch_t'($urandom);
    b_data_own <= point();
  end

  // Copy B takes copy A's input of the tracked channel
  always_comb begin
    b_restart = b_restart_own;
    b_loopctl = b_loopctl_own;
    b_mode = b_mode_own;
    b_tune = b_tune_own;
    b_restart[chan] = a_restart[chan];
    b_loopctl[chan] = a_loopctl[chan];
    b_mode[chan] = a_mode[chan];
    b_tune[chan] = a_tune[chan];
    if (u_harness.slot_chan == chan) begin
      b_data_valid = a_data_valid;
      b_hold = a_hold;
      b_epoch = a_epoch;
      b_data = a_data;
    end else begin
      b_data_valid = b_data_valid_own;
      b_hold = b_hold_own;
      b_epoch = b_epoch_own;
      b_data = b_data_own;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      posts <= 0;
      holds <= 0;
    end else begin
      if (u_harness.a_foff_valid && (u_harness.a_foff_chan == chan_t'(chan))) posts <= posts + 1;
      if (u_harness.a_dec_valid && (u_harness.a_dec.chan == chan_t'(chan)) && u_harness.a_dec.hold)
        holds <= holds + 1;
    end
  end

  initial begin
    if (!$value$plusargs("chan=%d", chan)) chan = CH_W'($urandom_range(NUM_CHANNELS - 1));
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (holds == 0 || posts == 0)
      $error("dh_eq_sim: no held decision or no offload post of the tracked channel");
    else
      $display(
          "dh_eq_sim PASSED: channel %0d, %0d held decisions, %0d offload posts", chan, holds, posts
      );
    $finish;
  end

endmodule
