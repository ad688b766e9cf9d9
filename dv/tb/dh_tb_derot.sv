// Derotator against a model of its NCO, offload step, output count and lock-post rules.
module dh_tb_derot;
  import dh_pkg::*;
  import dh_derot_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int CYCLES = 150000;
  localparam int POST_DELAY = 16;  // last token in to lock post out
  localparam int SETTLE_COUNT = 1 << (AVG_SHIFT + 1);
  localparam int AMPLITUDE = 20000;
  localparam int POST_RANGE = 1 << 22;
  localparam int HOLD_SLOTS[3] = '{25, 26, 400};  // slots of channel 0 with a flagged token

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [NUM_CHANNELS-1:0] restart;
  live_t [NUM_CHANNELS-1:0] live;
  loopctl_t [NUM_CHANNELS-1:0] loopctl;
  mode_t [NUM_CHANNELS-1:0] mode;
  tune_t [NUM_CHANNELS-1:0] tune;
  logic tok_valid;
  tok_t tok;
  logic out_valid;
  tok_t out_tok;
  logic foff_valid;
  chan_t foff_chan;
  logic signed [FOFF_W-1:0] foff;
  logic lock_valid;
  lock_post_t lock;

  dh_derot #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_restart   (restart),
      .i_live      (live),
      .i_loopctl   (loopctl),
      .i_tok_valid (tok_valid),
      .i_tok       (tok),
      .o_tok_valid (out_valid),
      .o_tok       (out_tok),
      .i_foff_valid(foff_valid),
      .i_foff_chan (foff_chan),
      .i_foff      (foff),
      .i_mode      (mode),
      .i_tune      (tune),
      .o_lock_valid(lock_valid),
      .o_lock      (lock)
  );

  // SETTINGS
  // Both channels close the loop on the tracking gear, so F moves only by
  // the offload step. Channel 1 runs open loop from slot 200 to 300.
  initial begin
    restart = '0;
    live = '0;
    loopctl = '0;
    mode = '0;
    tune = '0;
    live[0].carrier_freq = 24'sh01_2345;
    live[1].carrier_freq = -24'sh00_7531;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      loopctl[c].carrier_enable = 1'b1;
      loopctl[c].carrier_track = 1'b1;
      mode[c].order = QAM64;
      tune[c].carrier_acq = GAIN_ACQ;
    end
  end

  // MODEL
  function automatic int table_entry(int j, bit cosine);
    real angle;
    angle = 2.0 * 3.14159265358979323846 * real'(j) / 1024.0;
    return cosine ? int'($floor(
        32767.0 * $cos(angle) + 0.5
    )) : int'($floor(
        32767.0 * $sin(angle) + 0.5
    ));
  endfunction

  function automatic longint floor_shift(longint value, int shift);
    return (value >= 0) ? (value >> shift) : -((-value + (64'sd1 << shift) - 1) >> shift);
  endfunction

  function automatic int sat16(longint value);
    return (value > 32767) ? 32767 : (value < -32768) ? -32768 : int'(value);
  endfunction

  function automatic cplx_t rotate(cplx_t x, int theta);
    int index, quadrant, j, s, c, cos_value, sin_value;
    longint re, im;
    cplx_t y;
    index = ((theta + (1 << 13)) >> 14) & 1023;
    quadrant = index >> 8;
    j = index & 255;
    s = table_entry(j, 1'b0);
    c = table_entry(j, 1'b1);
    case (quadrant)
      0: begin
        cos_value = c;
        sin_value = s;
      end
      1: begin
        cos_value = -s;
        sin_value = c;
      end
      2: begin
        cos_value = -c;
        sin_value = -s;
      end
      default: begin
        cos_value = s;
        sin_value = -c;
      end
    endcase
    re   = longint'(x.re) * cos_value + longint'(x.im) * sin_value;
    im   = longint'(x.im) * cos_value - longint'(x.re) * sin_value;
    y.re = SAMPLE_W'(sat16(floor_shift(re + (1 << 14), 15)));
    y.im = SAMPLE_W'(sat16(floor_shift(im + (1 << 14), 15)));
    return y;
  endfunction

  // Per channel: theta, F, the slot's settings, mailbox, hold count and output count
  int theta[NUM_CHANNELS];
  longint freq[NUM_CHANNELS];
  longint offload_sum[NUM_CHANNELS];
  int mailbox_count[NUM_CHANNELS];
  int word[NUM_CHANNELS];
  bit slot_enable[NUM_CHANNELS];
  int hold_count[NUM_CHANNELS];
  int outputs[NUM_CHANNELS];
  int slots[NUM_CHANNELS];
  cplx_t expected[NUM_CHANNELS][$];
  bit [POST_DELAY:0] post_due;
  chan_t post_chan[POST_DELAY+1];

  int errors = 0;
  int compared = 0;
  int posts = 0;
  int offload_steps = 0;
  int first_post_slot[NUM_CHANNELS];

  function automatic void model_token(tok_t t);
    int c;
    longint sum;
    bit held;
    c = int'(t.hdr.chan);

    // slot start: settings and the mailbox
    if (t.hdr.first) begin
      word[c] = int'(live[c].carrier_freq);
      slot_enable[c] = loopctl[c].carrier_enable;
      if (loopctl[c].carrier_enable && loopctl[c].carrier_track && mailbox_count[c] != 0) begin
        sum = freq[c] + offload_sum[c];
        freq[c] = (sum > 64'sd2147483647) ? 64'sd2147483647 :
            (sum < -64'sd2147483648) ? -64'sd2147483648 : sum;
        offload_steps++;
      end
      offload_sum[c]   = 0;
      mailbox_count[c] = 0;
    end

    // rotation, then the NCO step
    if (t.data_valid) begin
      expected[c].push_back(rotate(t.data, theta[c]));
      theta[c] = (theta[c] + (slot_enable[c] ? word[c] + int'(floor_shift(freq[c], 8)) : word[c])) &
          32'h00FF_FFFF;
    end

    // output count, without held outputs
    held = t.data_valid && (t.hold || hold_count[c] != 0);
    if (t.hold) hold_count[c] = HOLD_SPAN;
    else if (t.data_valid && hold_count[c] != 0) hold_count[c]--;
    if (t.data_valid && !held && outputs[c] < SETTLE_COUNT) outputs[c]++;

    // slot end: a lock post once the count has reached 4,096
    if (t.hdr.last) begin
      slots[c]++;
      if (slot_enable[c] && outputs[c] >= SETTLE_COUNT) begin
        post_due[POST_DELAY]  = 1'b1;
        post_chan[POST_DELAY] = t.hdr.chan;
      end
    end
  endfunction

  // STIMULUS
  // One token every BEAT_CYCLES cycles in slot order, about three in four
  // with a sample. Posts land mid-slot of the other channel.
  int cycle = 0;
  int phase = 0;
  int beat = 0;
  int slot_chan = 0;
  int slot_count[NUM_CHANNELS];

  task automatic drive_cycle();
    tok_valid = 1'b0;
    tok = '0;
    foff_valid = 1'b0;
    foff_chan = '0;
    foff = '0;
    if (phase == 0) begin
      tok_valid = 1'b1;
      tok.hdr.chan = chan_t'(slot_chan);
      tok.hdr.beat = BEAT_W'(beat);
      tok.hdr.first = (beat == 0);
      tok.hdr.last = (beat == SLOT_BEATS - 1);
      tok.data_valid = ($urandom_range(3) != 0);
      if (tok.data_valid) begin
        tok.data.re = SAMPLE_W'($urandom_range(2 * AMPLITUDE) - AMPLITUDE);
        tok.data.im = SAMPLE_W'($urandom_range(2 * AMPLITUDE) - AMPLITUDE);
      end
      tok.strobe = tok.data_valid && beat[0];
      if (slot_chan == 0 && beat == 5) begin
        foreach (HOLD_SLOTS[k]) tok.hold |= (slot_count[0] == HOLD_SLOTS[k]);
      end
      model_token(tok);
    end else if (phase == 1 && beat == SLOT_BEATS / 2 && slot_count[slot_chan] % 3 == 1) begin
      foff_valid = 1'b1;
      foff_chan = chan_t'(1 - slot_chan);
      foff = FOFF_W'($urandom_range(2 * POST_RANGE) - POST_RANGE);
      offload_sum[1-slot_chan] += longint'(foff);
      mailbox_count[1-slot_chan]++;
    end
  endtask

  task automatic advance();
    if (phase == BEAT_CYCLES - 1) begin
      phase = 0;
      if (beat == SLOT_BEATS - 1) begin
        beat = 0;
        slot_count[slot_chan]++;
        slot_chan = (slot_chan + 1) % NUM_CHANNELS;
        loopctl[1].carrier_enable = !(slot_count[1] >= 200 && slot_count[1] < 300);
      end else begin
        beat++;
      end
    end else begin
      phase++;
    end
  endtask

  // CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_tok.data_valid) begin
        if (expected[int'(out_tok.hdr.chan)].size() == 0) begin
          $error("channel %0d: output without a sample in", out_tok.hdr.chan);
          errors++;
        end else begin
          cplx_t want;
          want = expected[int'(out_tok.hdr.chan)].pop_front();
          compared++;
          if (out_tok.data != want && errors < 20) begin
            $error("channel %0d output %0d: (%0d, %0d), model (%0d, %0d)", out_tok.hdr.chan,
                   compared, out_tok.data.re, out_tok.data.im, want.re, want.im);
          end
          errors += int'(out_tok.data != want);
        end
      end
      if (lock_valid != post_due[0] || (lock_valid && lock.chan != post_chan[0])) begin
        if (errors < 20) begin
          $error("cycle %0d: lock post %0b of channel %0d, model %0b of channel %0d", cycle,
                 lock_valid, lock.chan, post_due[0], post_chan[0]);
        end
        errors++;
      end
      if (lock_valid) begin
        posts++;
        if (first_post_slot[int'(lock.chan)] < 0)
          first_post_slot[int'(lock.chan)] = slots[int'(lock.chan)];
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (first_post_slot[c]) first_post_slot[c] = -1;
    tok_valid = 1'b0;
    tok = '0;
    foff_valid = 1'b0;
    foff_chan = '0;
    foff = '0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // The context store needs a swap every slot, so the tokens never stop,
    // and the last few samples in flight are left unchecked.
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      post_due = post_due >> 1;
      for (int k = 0; k < POST_DELAY; k++) post_chan[k] = post_chan[k+1];
      post_chan[POST_DELAY] = '0;
      drive_cycle();
      @(posedge clk);
      #0.5 advance();
    end

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      $display(
          "channel %0d: %0d slots, %0d outputs counted, first lock post after slot %0d, %0d samples left",
          c, slots[c], outputs[c], first_post_slot[c], expected[c].size());
      if (first_post_slot[c] < 0) begin
        $error("channel %0d never posted", c);
        errors++;
      end
    end
    $display("%0d outputs compared, %0d offload steps, %0d lock posts", compared, offload_steps,
             posts);
    if (offload_steps == 0 || compared == 0) begin
      $error("the run reached no offload step or no output");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else $fatal(1, "TEST FAILED: %0d errors", errors);
  end

endmodule
