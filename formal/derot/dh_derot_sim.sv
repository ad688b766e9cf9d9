// Random stimulus for the derotator isolation properties in simulation.
module dh_derot_sim;
  import dh_pkg::*;
  import dh_derot_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int CYCLES = 200_000;
  localparam int REGIME_CYCLES = 6_000;  // loop controls held this long

  logic clk;
  logic rst_n;
  logic [CH_W-1:0] chan;

  logic [NUM_CHANNELS-1:0] a_restart, b_restart, b_restart_own;
  live_t [NUM_CHANNELS-1:0] a_live, b_live, b_live_own;
  loopctl_t [NUM_CHANNELS-1:0] a_loopctl, b_loopctl, b_loopctl_own;
  mode_t [NUM_CHANNELS-1:0] a_mode, b_mode, b_mode_own;
  tune_t [NUM_CHANNELS-1:0] a_tune, b_tune, b_tune_own;
  logic a_data_valid, b_data_valid, b_data_valid_own;
  logic a_strobe, b_strobe, b_strobe_own;
  logic a_hold, b_hold, b_hold_own;
  epoch_t a_epoch, b_epoch, b_epoch_own;
  cplx_t a_data, b_data, b_data_own;
  logic a_foff_valid, b_foff_valid, b_foff_valid_own;
  chan_t a_foff_chan, b_foff_chan, b_foff_chan_own;
  logic signed [FOFF_W-1:0] a_foff, b_foff, b_foff_own;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  dh_derot_harness u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_chan      (chan),
      .a_restart   (a_restart),
      .a_live      (a_live),
      .a_loopctl   (a_loopctl),
      .a_mode      (a_mode),
      .a_tune      (a_tune),
      .a_data_valid(a_data_valid),
      .a_strobe    (a_strobe),
      .a_hold      (a_hold),
      .a_epoch     (a_epoch),
      .a_data      (a_data),
      .a_foff_valid(a_foff_valid),
      .a_foff_chan (a_foff_chan),
      .a_foff      (a_foff),
      .b_restart   (b_restart),
      .b_live      (b_live),
      .b_loopctl   (b_loopctl),
      .b_mode      (b_mode),
      .b_tune      (b_tune),
      .b_data_valid(b_data_valid),
      .b_strobe    (b_strobe),
      .b_hold      (b_hold),
      .b_epoch     (b_epoch),
      .b_data      (b_data),
      .b_foff_valid(b_foff_valid),
      .b_foff_chan (b_foff_chan),
      .b_foff      (b_foff)
  );

  // STIMULUS
  // Loop controls change every few thousand cycles, so each channel spends
  // time acquiring, tracking with offload posts and open. The open-loop word
  // differs per channel, and level-step holds are rare.
  int now;
  int holds;
  int posts;

  function automatic live_t new_live();
    live_t live;
    live = live_t'({$urandom, $urandom});
    live.carrier_freq = CFREQ_W'($signed($urandom_range(200_000)) - 100_000);
    return live;
  endfunction

  function automatic tune_t new_tune();
    tune_t tune;
    tune = tune_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    tune.carrier_acq.ki_shift = 5'($urandom_range(20, 8));
    return tune;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || (now % REGIME_CYCLES == 0)) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        a_live[c] <= new_live();
        a_loopctl[c] <= loopctl_t'($urandom);
        a_mode[c] <= mode_t'({$urandom, $urandom});
        a_tune[c] <= new_tune();
        b_live_own[c] <= new_live();
        b_loopctl_own[c] <= loopctl_t'($urandom);
        b_mode_own[c] <= mode_t'({$urandom, $urandom});
        b_tune_own[c] <= new_tune();
      end
    end
    now <= rst_n ? now + 1 : 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      a_restart[c] <= ($urandom_range(29_999) == 0);
      b_restart_own[c] <= ($urandom_range(29_999) == 0);
    end
    a_data_valid <= ($urandom_range(7) != 0);
    a_strobe <= $urandom_range(1);
    a_hold <= ($urandom_range(299) == 0);
    a_epoch <= epoch_t'($urandom);
    a_data <= cplx_t'($urandom);
    b_data_valid_own <= ($urandom_range(7) != 0);
    b_strobe_own <= $urandom_range(1);
    b_hold_own <= ($urandom_range(299) == 0);
    b_epoch_own <= epoch_t'($urandom);
    b_data_own <= cplx_t'($urandom);
    a_foff_valid <= ($urandom_range(5) == 0);
    a_foff_chan <= chan_t'($urandom_range(NUM_CHANNELS - 1));
    a_foff <= FOFF_W'($signed($urandom_range(2_000_000)) - 1_000_000);
    b_foff_valid_own <= ($urandom_range(5) == 0);
    b_foff_chan_own <= chan_t'($urandom_range(NUM_CHANNELS - 1));
    b_foff_own <= FOFF_W'($signed($urandom_range(2_000_000)) - 1_000_000);
  end

  // Copy B takes copy A's input of the tracked channel. A post of its own for
  // the tracked channel is dropped.
  always_comb begin
    b_restart = b_restart_own;
    b_live = b_live_own;
    b_loopctl = b_loopctl_own;
    b_mode = b_mode_own;
    b_tune = b_tune_own;
    b_restart[chan] = a_restart[chan];
    b_live[chan] = a_live[chan];
    b_loopctl[chan] = a_loopctl[chan];
    b_mode[chan] = a_mode[chan];
    b_tune[chan] = a_tune[chan];
    if (u_harness.slot_chan == chan) begin
      b_data_valid = a_data_valid;
      b_strobe = a_strobe;
      b_hold = a_hold;
      b_epoch = a_epoch;
      b_data = a_data;
    end else begin
      b_data_valid = b_data_valid_own;
      b_strobe = b_strobe_own;
      b_hold = b_hold_own;
      b_epoch = b_epoch_own;
      b_data = b_data_own;
    end
    b_foff_chan = b_foff_chan_own;
    b_foff = b_foff_own;
    b_foff_valid = b_foff_valid_own && (b_foff_chan_own != chan_t'(chan));
    if (a_foff_valid && (a_foff_chan == chan_t'(chan))) begin
      b_foff_valid = 1'b1;
      b_foff_chan = a_foff_chan;
      b_foff = a_foff;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) posts <= 0;
    else if (a_foff_valid && (a_foff_chan == chan_t'(chan)) && a_loopctl[chan].carrier_enable
             && a_loopctl[chan].carrier_track)
      posts <= posts + 1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) holds <= 0;
    else if (u_harness.a_out_valid && (u_harness.a_out.hdr.chan == chan_t'(chan)) && u_harness.a_out.hold)
      holds <= holds + 1;
  end

  initial begin
    if (!$value$plusargs("chan=%d", chan)) chan = CH_W'($urandom_range(NUM_CHANNELS - 1));
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (holds == 0 || posts == 0)
      $error("dh_derot_sim: no held token or no taken post of the tracked channel");
    else
      $display(
          "dh_derot_sim PASSED: channel %0d, %0d held tokens, %0d posts while tracking",
          chan,
          holds,
          posts
      );
    $finish;
  end

endmodule
