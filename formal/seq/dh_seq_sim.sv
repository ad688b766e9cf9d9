// Random stimulus for the sequencer isolation properties in simulation.
module dh_seq_sim;
  import dh_pkg::*;
  import dh_seq_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int CYCLES = 300_000;
  localparam int REGIME_CYCLES = 4_000;

  typedef struct packed {
    logic [3:0] agc;        // chance in 16 that an AGC post is good, bad in the rest
    logic [3:0] loops;      // the same for the other three detectors
    logic       frame;      // frame lock level
    logic [3:0] gain_step;  // gain posts this many 1/16 octave above the base
    logic       enable;
    logic       override;
  } regime_t;

  logic clk;
  logic rst_n;
  logic [CH_W-1:0] chan;
  int now;

  // Inputs of the two copies
  // Inputs of the two copies, and copy B's own draws before the tracked
  // channel's input is replaced by copy A's
  logic [NUM_CHANNELS-1:0] a_enable, b_enable, b_enable_own;
  logic [NUM_CHANNELS-1:0] a_restart, b_restart, b_restart_own;
  mode_t [NUM_CHANNELS-1:0] a_mode, b_mode, b_mode_own;
  tune_t [NUM_CHANNELS-1:0] a_tune, b_tune, b_tune_own;
  logic [NUM_CHANNELS-1:0] a_override, b_override, b_override_own;
  loopctl_t [NUM_CHANNELS-1:0] a_loopctl_sw, b_loopctl_sw, b_loopctl_sw_own;
  logic [SEQ_DETECTORS-1:0] a_post_valid, b_post_valid, b_post_valid_own;
  lock_post_t [SEQ_DETECTORS-1:0] a_post, b_post, b_post_own;
  lock_post_t a_eq_carrier, b_eq_carrier, b_eq_carrier_own;
  logic [NUM_CHANNELS-1:0] a_frame_lock, b_frame_lock, b_frame_lock_own;
  logic a_pkt_valid, b_pkt_valid, b_pkt_valid_own;
  chan_t a_pkt_chan, b_pkt_chan, b_pkt_chan_own;
  logic a_gain_valid, b_gain_valid, b_gain_valid_own;
  chan_t a_gain_chan, b_gain_chan, b_gain_chan_own;
  logic signed [SEQ_GAIN_W-1:0] a_gain, b_gain, b_gain_own;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  dh_seq_harness u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_chan      (chan),
      .a_enable    (a_enable),
      .a_restart   (a_restart),
      .a_mode      (a_mode),
      .a_tune      (a_tune),
      .a_override  (a_override),
      .a_loopctl_sw(a_loopctl_sw),
      .a_post_valid(a_post_valid),
      .a_post      (a_post),
      .a_eq_carrier(a_eq_carrier),
      .a_frame_lock(a_frame_lock),
      .a_pkt_valid (a_pkt_valid),
      .a_pkt_chan  (a_pkt_chan),
      .a_gain_valid(a_gain_valid),
      .a_gain_chan (a_gain_chan),
      .a_gain      (a_gain),
      .b_enable    (b_enable),
      .b_restart   (b_restart),
      .b_mode      (b_mode),
      .b_tune      (b_tune),
      .b_override  (b_override),
      .b_loopctl_sw(b_loopctl_sw),
      .b_post_valid(b_post_valid),
      .b_post      (b_post),
      .b_eq_carrier(b_eq_carrier),
      .b_frame_lock(b_frame_lock),
      .b_pkt_valid (b_pkt_valid),
      .b_pkt_chan  (b_pkt_chan),
      .b_gain_valid(b_gain_valid),
      .b_gain_chan (b_gain_chan),
      .b_gain      (b_gain)
  );

  // REGIMES
  // Each channel of each copy keeps a regime for a few thousand cycles, so
  // runs of good and bad posts are long enough to lock, lose the signal and
  // wait for it.
  regime_t [NUM_CHANNELS-1:0] a_regime, b_regime;

  function automatic regime_t new_regime();
    regime_t regime;
    regime.agc = 4'($urandom_range(15));
    if ($urandom_range(2) == 0) regime.agc = 4'd0;
    if ($urandom_range(2) == 0) regime.agc = 4'd15;
    regime.loops = ($urandom_range(1) == 0) ? 4'd15 : 4'($urandom_range(15));
    regime.frame = ($urandom_range(2) != 0);
    regime.gain_step = ($urandom_range(2) == 0) ? 4'($urandom_range(15)) : 4'd0;
    regime.enable = ($urandom_range(19) != 0);
    regime.override = ($urandom_range(9) == 0);
    return regime;
  endfunction

  function automatic mode_t new_mode();
    mode_t mode;
    mode = mode_t'($urandom);
    mode.order = qam_e'($urandom_range(4));
    mode.decim = decim_e'($urandom_range(2));
    mode.ratio = RATIO_W'($urandom_range(2 ** 24 - 1, 2 ** 22));
    return mode;
  endfunction

  function automatic tune_t new_tune();
    tune_t tune;
    tune = tune_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    tune.frame_timeout = 16'($urandom_range(400));
    tune.los_margin = 16'($urandom_range(4096));
    return tune;
  endfunction

  // One post of a detector for channel ch under its regime
  function automatic lock_post_t new_post(int ch, logic [3:0] chance);
    lock_post_t post;
    post = lock_post_t'($urandom);
    post.chan = chan_t'(ch);
    post.good = ($urandom_range(15) < chance);
    post.bad = !post.good;
    if ($urandom_range(15) == 0) post.bad = post.good;
    return post;
  endfunction

  // STIMULUS
  // Each copy restarts a channel one cycle after its request, as the register
  // file does, and both copies restart the tracked channel on copy A's request.
  logic [NUM_CHANNELS-1:0] a_request_r, b_request_r;
  int waits;
  int wait_ends;
  int wait_cycles;
  int requests;

  always_ff @(posedge clk) begin
    a_request_r <= u_harness.a_restart_req;
    b_request_r <= u_harness.b_restart_req;
  end

  always @(posedge clk) begin
    int ch;
    now <= now + 1;

    if (now % REGIME_CYCLES == 0) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        a_regime[c] = new_regime();
        b_regime[c] = new_regime();
        a_mode[c] <= new_mode();
        a_tune[c] <= new_tune();
        a_loopctl_sw[c] <= loopctl_t'($urandom);
        b_mode_own[c] <= new_mode();
        b_tune_own[c] <= new_tune();
        b_loopctl_sw_own[c] <= loopctl_t'($urandom);
      end
    end

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      a_enable[c] <= a_regime[c].enable;
      a_override[c] <= a_regime[c].override;
      a_frame_lock[c] <= a_regime[c].frame ^ ($urandom_range(499) == 0);
      a_restart[c] <= a_request_r[c] || ($urandom_range(19_999) == 0);
      b_enable_own[c] <= b_regime[c].enable;
      b_override_own[c] <= b_regime[c].override;
      b_frame_lock_own[c] <= b_regime[c].frame ^ ($urandom_range(499) == 0);
      b_restart_own[c] <= b_request_r[c] || ($urandom_range(19_999) == 0);
    end

    // posts, one chance in four per detector and cycle
    for (int d = 0; d < SEQ_DETECTORS; d++) begin
      ch = $urandom_range(NUM_CHANNELS - 1);
      a_post_valid[d] <= ($urandom_range(3) == 0);
      a_post[d] <= new_post(ch, (d == SEQ_DET_AGC) ? a_regime[ch].agc : a_regime[ch].loops);
      ch = $urandom_range(NUM_CHANNELS - 1);
      b_post_valid_own[d] <= ($urandom_range(3) == 0);
      b_post_own[d] <= new_post(ch, (d == SEQ_DET_AGC) ? b_regime[ch].agc : b_regime[ch].loops);
    end

    // the phase loop's carrier verdict rides with the equalizer's post
    a_eq_carrier <= new_post(a_post[SEQ_DET_EQ].chan, a_regime[a_post[SEQ_DET_EQ].chan].loops);
    b_eq_carrier_own <= new_post(b_post_own[SEQ_DET_EQ].chan, b_regime[b_post_own[SEQ_DET_EQ].chan].loops);

    // packets and gain posts, the gain near a level set by the regime
    a_pkt_valid <= ($urandom_range(15) == 0);
    a_pkt_chan <= chan_t'($urandom_range(NUM_CHANNELS - 1));
    b_pkt_valid_own <= ($urandom_range(15) == 0);
    b_pkt_chan_own <= chan_t'($urandom_range(NUM_CHANNELS - 1));
    ch = $urandom_range(NUM_CHANNELS - 1);
    a_gain_valid <= ($urandom_range(47) == 0);
    a_gain_chan <= chan_t'(ch);
    a_gain <= SEQ_GAIN_W'(1024 + 1024 * int'(a_regime[ch].gain_step) + $urandom_range(63));
    ch = $urandom_range(NUM_CHANNELS - 1);
    b_gain_valid_own <= ($urandom_range(47) == 0);
    b_gain_chan_own <= chan_t'(ch);
    b_gain_own <= SEQ_GAIN_W'(1024 + 1024 * int'(b_regime[ch].gain_step) + $urandom_range(63));
  end

  // Copy B takes copy A's input of the tracked channel. A post, packet or
  // gain post of its own for the tracked channel is dropped.
  always_comb begin
    b_enable = b_enable_own;
    b_restart = b_restart_own;
    b_mode = b_mode_own;
    b_tune = b_tune_own;
    b_override = b_override_own;
    b_loopctl_sw = b_loopctl_sw_own;
    b_frame_lock = b_frame_lock_own;
    b_enable[chan] = a_enable[chan];
    b_restart[chan] = a_restart[chan];
    b_mode[chan] = a_mode[chan];
    b_tune[chan] = a_tune[chan];
    b_override[chan] = a_override[chan];
    b_loopctl_sw[chan] = a_loopctl_sw[chan];
    b_frame_lock[chan] = a_frame_lock[chan];
    for (int d = 0; d < SEQ_DETECTORS; d++) begin
      b_post[d] = b_post_own[d];
      b_post_valid[d] = b_post_valid_own[d] && (b_post_own[d].chan != chan_t'(chan));
      if (a_post_valid[d] && (a_post[d].chan == chan_t'(chan))) begin
        b_post[d] = a_post[d];
        b_post_valid[d] = 1'b1;
      end
    end
    b_eq_carrier = b_eq_carrier_own;
    if (a_post_valid[SEQ_DET_EQ] && (a_post[SEQ_DET_EQ].chan == chan_t'(chan))) b_eq_carrier = a_eq_carrier;
    b_pkt_chan  = b_pkt_chan_own;
    b_pkt_valid = b_pkt_valid_own && (b_pkt_chan_own != chan_t'(chan));
    if (a_pkt_valid && (a_pkt_chan == chan_t'(chan))) begin
      b_pkt_chan  = a_pkt_chan;
      b_pkt_valid = 1'b1;
    end
    b_gain_chan = b_gain_chan_own;
    b_gain = b_gain_own;
    b_gain_valid = b_gain_valid_own && (b_gain_chan_own != chan_t'(chan));
    if (a_gain_valid && (a_gain_chan == chan_t'(chan))) begin
      b_gain_chan = a_gain_chan;
      b_gain = a_gain;
      b_gain_valid = 1'b1;
    end
  end

  initial begin
    if (!$value$plusargs("chan=%d", chan)) chan = CH_W'($urandom_range(NUM_CHANNELS - 1));
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (waits == 0 || wait_ends == 0) begin
      $error("dh_seq_sim: the tracked channel did not both enter and leave the LOS wait (%0d, %0d)",
             waits, wait_ends);
    end else begin
      $display(
          "dh_seq_sim PASSED: channel %0d, %0d requests, %0d LOS waits, %0d ended, %0d cycles waiting",
          chan, requests, waits, wait_ends, wait_cycles);
    end
    $finish;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requests <= 0;
      waits <= 0;
      wait_ends <= 0;
      wait_cycles <= 0;
    end else begin
      if (u_harness.a_restart_req[chan]) requests <= requests + 1;
      if (u_harness.a_los_wait[chan] && !$past(u_harness.a_los_wait[chan])) waits <= waits + 1;
      if (!u_harness.a_los_wait[chan] && $past(u_harness.a_los_wait[chan]))
        wait_ends <= wait_ends + 1;
      if (u_harness.a_los_wait[chan]) wait_cycles <= wait_cycles + 1;
    end
  end

endmodule
