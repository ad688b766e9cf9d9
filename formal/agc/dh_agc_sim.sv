// Random stimulus for the AGC isolation properties in simulation.
module dh_agc_sim;
  import dh_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int CYCLES = 200_000;
  localparam int LEVEL_CYCLES = 6_000;  // input level held this long, then a step

  logic clk;
  logic rst_n;
  logic [CH_W-1:0] chan;

  logic [NUM_CHANNELS-1:0] a_restart, b_restart, b_restart_own;
  live_t [NUM_CHANNELS-1:0] a_live, b_live, b_live_own;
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

  dh_agc_harness u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_chan      (chan),
      .a_restart   (a_restart),
      .a_live      (a_live),
      .a_mode      (a_mode),
      .a_tune      (a_tune),
      .a_data_valid(a_data_valid),
      .a_hold      (a_hold),
      .a_epoch     (a_epoch),
      .a_data      (a_data),
      .b_restart   (b_restart),
      .b_live      (b_live),
      .b_mode      (b_mode),
      .b_tune      (b_tune),
      .b_data_valid(b_data_valid),
      .b_hold      (b_hold),
      .b_epoch     (b_epoch),
      .b_data      (b_data)
  );

  // STIMULUS
  // Each channel of each copy has its own input level, which steps by up to
  // 30 dB now and then, so the AGC jumps and holds.
  int a_level[NUM_CHANNELS];
  int b_level[NUM_CHANNELS];
  int now;
  int holds;

  function automatic live_t new_live();
    live_t live;
    live = live_t'({$urandom, $urandom});
    live.agc_setpoint = ($urandom_range(1) == 0) ? 16'd0 : 16'($urandom_range(60_000, 1_000));
    live.agc_shift = 4'($urandom_range(8));
    return live;
  endfunction

  function automatic cplx_t sample (int level);
    cplx_t value;
    value.re = SAMPLE_W'($signed($urandom_range(2 * level)) - level);
    value.im = SAMPLE_W'($signed($urandom_range(2 * level)) - level);
    return value;
  endfunction

  always @(posedge clk) begin
    int slot;
    slot = int'(u_harness.slot_chan);
    if (!rst_n || (now % LEVEL_CYCLES == 0)) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        a_level[c] = ($urandom_range(1) == 0) ? $urandom_range(600, 200) :
            $urandom_range(20_000, 2_000);
        b_level[c] = ($urandom_range(1) == 0) ? $urandom_range(600, 200) :
            $urandom_range(20_000, 2_000);
        a_live[c] <= new_live();
        a_mode[c] <= mode_t'({$urandom, $urandom});
        a_tune[c] <= tune_t'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
        b_live_own[c] <= new_live();
        b_mode_own[c] <= mode_t'({$urandom, $urandom});
        b_tune_own[c] <= tune_t'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
      end
    end
    now <= rst_n ? now + 1 : 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      a_restart[c] <= ($urandom_range(29_999) == 0);
      b_restart_own[c] <= ($urandom_range(29_999) == 0);
    end
    a_data_valid <= ($urandom_range(7) != 0);
    a_hold <= ($urandom_range(999) == 0);
    a_epoch <= epoch_t'(slot);
    a_data <= sample (a_level[slot]);
    b_data_valid_own <= ($urandom_range(7) != 0);
    b_hold_own <= ($urandom_range(999) == 0);
    b_epoch_own <= epoch_t'($urandom);
    b_data_own <= sample (b_level[slot]);
  end

  // Copy B takes copy A's input of the tracked channel
  always_comb begin
    b_restart = b_restart_own;
    b_live = b_live_own;
    b_mode = b_mode_own;
    b_tune = b_tune_own;
    b_restart[chan] = a_restart[chan];
    b_live[chan] = a_live[chan];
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
    if (holds == 0) $error("dh_agc_sim: no held token of the tracked channel");
    else $display("dh_agc_sim PASSED: channel %0d, %0d held tokens", chan, holds);
    $finish;
  end

endmodule
