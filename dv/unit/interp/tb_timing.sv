// Closed timing loop of the interpolator and timing detector at two channels.
module tb_timing;
  import dh_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int MAX_SAMPLES = 160000;
  localparam int MAX_SYMBOLS = 40000;
  localparam real MER_LIMIT_DB = 25.0;  // unit check of the loop, QPSK at 0.15 roll-off
  localparam real INTEG_TOLERANCE = 0.1;  // of the clock offset
  localparam int LOCK_WINDOW = 2 ** dh_interp_pkg::LOCK_WINDOW_LOG2;
  localparam int WATCHDOG_CYCLES = 5_000_000;
  localparam int REST_ERRORS = 2 ** dh_interp_pkg::REST_W - 1;  // posts on the limit before a reload
  localparam int SLOT_ERRORS = 8;  // errors a slot can post before its lock post
  localparam int LIMIT_SAMPLES = 44000;  // per channel in the limit case
  localparam int LIMIT_RELEASE = 20000;  // channel 0's sample that restores the reset bound
  localparam logic [7:0] LIMIT_LOW = 8'd8;  // 488 ppm, far below channel 0's offset
  localparam int PRE_TAPS = dh_interp_pkg::PRE_HISTORY + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT
  logic [NUM_CHANNELS-1:0] restart;
  mode_t [NUM_CHANNELS-1:0] mode;
  loopctl_t [NUM_CHANNELS-1:0] loopctl;
  logic tok_valid;
  tok_t tok;
  logic interp_valid;
  tok_t interp_tok;
  logic tim_valid;
  chan_t tim_chan;
  logic signed [23:0] tim_prop;
  logic signed [23:0] tim_integ;
  logic clamp_valid;
  chan_t clamp_chan;
  epoch_t tim_epoch;
  tune_t [NUM_CHANNELS-1:0] tune;
  logic lock_valid;
  lock_post_t lock;

  dh_interp #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_interp (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_restart    (restart),
      .i_mode       (mode),
      .i_loopctl    (loopctl),
      .i_tok_valid  (tok_valid),
      .i_tok        (tok),
      .o_tok_valid  (interp_valid),
      .o_tok        (interp_tok),
      .i_tim_valid  (tim_valid),
      .i_tim_chan   (tim_chan),
      .i_tim_prop   (tim_prop),
      .i_tim_integ  (tim_integ),
      .o_clamp_valid(clamp_valid),
      .o_clamp_chan (clamp_chan)
  );

  // The detector reads the interpolator output directly, since the stimulus
  // already has the raised-cosine pulses that the matched filter would give.
  // Its pre-filter takes the same samples one beat earlier, as the derotator
  // output leads the matched filter's.
  logic [BEAT_CYCLES-1:0] ted_valid_r;
  tok_t ted_tok_r[BEAT_CYCLES];
  logic tim_reload;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ted_valid_r <= '0;
    end else begin
      ted_valid_r <= {ted_valid_r[BEAT_CYCLES-2:0], interp_valid};
    end
    ted_tok_r[0] <= interp_tok;
    for (int s = 1; s < BEAT_CYCLES; s++) begin
      ted_tok_r[s] <= ted_tok_r[s-1];
    end
  end

  dh_ted #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ted (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_restart   (restart),
      .i_loopctl   (loopctl),
      .i_tok_valid (ted_valid_r[BEAT_CYCLES-1]),
      .i_tok       (ted_tok_r[BEAT_CYCLES-1]),
      .i_acq_valid (interp_valid),
      .i_acq_tok   (interp_tok),
      .o_tim_valid (tim_valid),
      .o_tim_chan  (tim_chan),
      .o_tim_epoch (tim_epoch),
      .o_tim_prop  (tim_prop),
      .o_tim_integ (tim_integ),
      .o_tim_reload(tim_reload),
      .i_tune      (tune),
      .i_mode      (mode),
      .o_lock_valid(lock_valid),
      .o_lock      (lock)
  );

  // STIMULUS
  int samples_re[NUM_CHANNELS][MAX_SAMPLES];
  int samples_im[NUM_CHANNELS][MAX_SAMPLES];
  int num_samples[NUM_CHANNELS];
  int noise_samples[NUM_CHANNELS];  // noise alone before the signal
  int track_sample[NUM_CHANNELS];  // tracking gear from this sample on
  int ratio_word[NUM_CHANNELS];
  real period[NUM_CHANNELS];
  real amp[NUM_CHANNELS];

  // OUTPUT RECORD
  real sym_re[NUM_CHANNELS][MAX_SYMBOLS];
  real sym_im[NUM_CHANNELS][MAX_SYMBOLS];
  int sym_sample[NUM_CHANNELS][MAX_SYMBOLS];
  int num_syms[NUM_CHANNELS];
  int sent[NUM_CHANNELS];
  int sent_sample[NUM_CHANNELS][64];  // sample index of the tokens in flight, by beat
  logic signed [23:0] last_integ[NUM_CHANNELS];
  int clamps[NUM_CHANNELS];

  // LOCK POSTS
  // On-time samples since the start or restart, the first post with a verdict,
  // and the posts seen during the noise and over the last eighth of the signal.
  int lock_syms[NUM_CHANNELS];
  int first_verdict[NUM_CHANNELS];
  int noise_good[NUM_CHANNELS];
  int noise_bad[NUM_CHANNELS];
  int end_posts[NUM_CHANNELS];
  int end_good[NUM_CHANNELS];
  logic restarted = 1'b0;
  int errors = 0;

  // INTEGRATOR LIMIT
  // Posts with the integrator on its bound since the channel's last good lock
  // post, and reloads, per channel. The bound is the ratio times BOUND / 2^6
  // in 2^-32, and the mailbox carries the integrator / 2^8 rounded down. The
  // detector clears its own count when it judges a slot good, before that
  // slot's errors, so the count here may lag it by one slot's errors.
  int on_bound[NUM_CHANNELS];
  int reloads[NUM_CHANNELS];
  int release_sample;  // channel 0's bound returns to the reset value here

  always @(posedge clk) begin
    if (rst_n && tim_valid) begin
      automatic int c = int'(tim_chan);
      automatic longint bound = (longint'(ratio_word[c]) * longint'(tune[c].timing_limit)) >>> 6;
      automatic longint high = bound >>> 8;
      automatic longint low = -((bound + 255) >>> 8);
      automatic longint integ = longint'(tim_integ);
      if (integ > high || integ < low) begin
        $error("tb_timing: channel %0d integrator %0d beyond its bound %0d", c, integ, high);
        errors++;
      end
      if (tim_reload) begin
        reloads[c]++;
        if (integ != 0 || on_bound[c] > REST_ERRORS || on_bound[c] < REST_ERRORS - SLOT_ERRORS) begin
          $error("tb_timing: channel %0d reload to %0d after %0d posts on the bound", c, integ,
                 on_bound[c]);
          errors++;
        end
        on_bound[c] = 0;
      end else if (integ == high || integ == low) begin
        on_bound[c]++;
      end
    end
    if (rst_n && lock_valid && lock.good) on_bound[int'(lock.chan)] = 0;
  end

  // COUNT CLEAR
  // A good verdict clears the channel's count of errors on the bound, and the
  // channel's next integrator write-back must count from zero. The verdict
  // lands one cycle before the slot's first integrator read, so this also
  // guards that order against a change of the detector's latencies.
  logic [NUM_CHANNELS-1:0] clear_pending;
  int clears;
  int clears_counted;  // the count was above zero when it was cleared
  int clears_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_pending <= '0;
    end else begin
      if (u_ted.back) begin
        automatic int c = int'(u_ted.chan_r[u_ted.CHAN_STAGE]);
        if (clear_pending[c]) begin
          clears_checked++;
          if (u_ted.rest_new > 1 || u_ted.reload) begin
            $error("tb_timing: channel %0d counts %0d errors on the bound after a good verdict", c,
                   u_ted.rest_new);
            errors++;
          end
          clear_pending[c] <= 1'b0;
        end
      end
      if (u_ted.judge_at[u_ted.JUDGE_CYCLES-1] && u_ted.verdict_good) begin
        clears++;
        if (u_ted.work.rest != 0) clears_counted++;
        clear_pending[int'(u_ted.judge_chan_r)] <= 1'b1;
      end
    end
  end

  // LOCK DETECTOR MODEL
  // Channel 0's posts in both passes against a model of the sub-window
  // sums. The judge reads kept sub-window 0 before the slot's first sample
  // is summed, sub-windows 1 and 2 after it, and sub-window 3 after the
  // second sample, as the detector's register file is read and written.
  localparam int LOCK_SUBS = dh_interp_pkg::LOCK_SUBS;
  localparam int LOCK_SUB = 2 ** dh_interp_pkg::LOCK_SUB_LOG2;

  logic lock_model_on;
  longint lock_sum;
  longint lock_diff;
  int lock_count;
  int lock_kept;
  int lock_slot;
  longint kept_sum[LOCK_SUBS];
  longint kept_diff[LOCK_SUBS];
  longint judged_sum;
  longint judged_diff;
  logic judged_full;
  int lock_beat;
  logic expect_good[$];
  logic expect_bad[$];
  int lock_checked;

  function automatic longint lock_cut(logic signed [SAMPLE_W-1:0] value);
    automatic int scaled = int'(value) >>> 7;
    if (scaled > 127) return 127;
    if (scaled < -127) return -127;
    return longint'(scaled);
  endfunction

  task automatic lock_model_sample(tok_t t);
    automatic longint power;
    automatic longint sum_add;
    automatic longint diff_add;
    if (!t.data_valid) return;
    power = lock_cut(t.data.re) ** 2 + lock_cut(t.data.im) ** 2;
    sum_add = lock_sum + power;
    diff_add = t.strobe ? lock_diff + power : lock_diff - power;
    if (t.strobe && lock_count == LOCK_SUB - 1) begin
      kept_sum[lock_slot] = sum_add >>> 10;
      kept_diff[lock_slot] = diff_add >>> 10;
      lock_slot = (lock_slot + 1) % LOCK_SUBS;
      if (lock_kept < LOCK_SUBS) lock_kept++;
      lock_count = 0;
      lock_sum   = 0;
      lock_diff  = 0;
    end else begin
      if (t.strobe) lock_count++;
      lock_sum  = sum_add;
      lock_diff = diff_add;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && lock_model_on && ted_valid_r[BEAT_CYCLES-1] &&
        ted_tok_r[BEAT_CYCLES-1].hdr.chan == '0) begin
      automatic tok_t t = ted_tok_r[BEAT_CYCLES-1];
      lock_beat = t.hdr.first ? 0 : lock_beat + 1;
      if (lock_beat == 0) begin
        judged_full = (lock_kept == LOCK_SUBS);
        judged_sum  = kept_sum[0];
        judged_diff = kept_diff[0];
        lock_model_sample(t);
        judged_sum += kept_sum[1] + kept_sum[2];
        judged_diff += kept_diff[1] + kept_diff[2];
      end else if (lock_beat == 1) begin
        lock_model_sample(t);
        judged_sum += kept_sum[3];
        judged_diff += kept_diff[3];
        expect_good.push_back(judged_full && judged_diff * 64 > judged_sum);
        expect_bad.push_back(judged_full && judged_diff * 256 <= judged_sum);
      end else begin
        lock_model_sample(t);
      end
    end
    if (rst_n && lock_model_on && lock_valid && lock.chan == '0) begin
      if (expect_good.size() == 0) begin
        $error("tb_timing: channel 0 lock post without a judged slot");
        errors++;
      end else begin
        automatic logic want_good = expect_good.pop_front();
        automatic logic want_bad = expect_bad.pop_front();
        lock_checked++;
        if (lock.good != want_good || lock.bad != want_bad) begin
          $error("tb_timing: channel 0 lock post %0d good %0b bad %0b, model good %0b bad %0b",
                 lock_checked, lock.good, lock.bad, want_good, want_bad);
          errors++;
        end
      end
    end
  end

  // PRE-FILTER
  // Channel 0 is never restarted, so every filtered sample of its acquisition
  // gear is the tap sum over its last nine samples, rounded half up.
  int pre_taps[PRE_TAPS] = '{-1, 1, -2, 2, 16, 2, -2, 1, -1};
  int pre_line_re[PRE_TAPS];
  int pre_line_im[PRE_TAPS];
  int pre_expect_re[$];
  int pre_expect_im[$];
  int pre_checked;

  function automatic int pre_round(int sum);
    return (sum + 16) >>> 5;
  endfunction

  always @(posedge clk) begin
    if (rst_n && interp_valid && interp_tok.data_valid && interp_tok.hdr.chan == '0) begin
      automatic int sum_re = 0;
      automatic int sum_im = 0;
      for (int k = PRE_TAPS - 1; k > 0; k--) begin
        pre_line_re[k] = pre_line_re[k-1];
        pre_line_im[k] = pre_line_im[k-1];
      end
      pre_line_re[0] = int'(interp_tok.data.re);
      pre_line_im[0] = int'(interp_tok.data.im);
      for (int k = 0; k < PRE_TAPS; k++) begin
        sum_re += pre_taps[k] * pre_line_re[k];
        sum_im += pre_taps[k] * pre_line_im[k];
      end
      pre_expect_re.push_back(pre_round(sum_re));
      pre_expect_im.push_back(pre_round(sum_im));
    end
    if (rst_n && u_ted.late && u_ted.chan_r[dh_interp_pkg::PRE_LATENCY-1] == '0) begin
      automatic int want_re = pre_expect_re.pop_front();
      automatic int want_im = pre_expect_im.pop_front();
      if (!u_ted.late_track) begin
        pre_checked++;
        if (int'(u_ted.filtered.re) != want_re || int'(u_ted.filtered.im) != want_im) begin
          $error("tb_timing: pre-filter gave (%0d, %0d) for (%0d, %0d)", u_ted.filtered.re,
                 u_ted.filtered.im, want_re, want_im);
          errors++;
        end
      end
    end
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "tb_timing: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic read_stimulus(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_timing: cannot open %s", path);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if ($fscanf(
              fd,
              " chan %d %f %f %d %d %d",
              ratio_word[c],
              period[c],
              amp[c],
              num_samples[c],
              noise_samples[c],
              track_sample[c]
          ) != 6)
        $fatal(1, "tb_timing: bad channel line");
      if (num_samples[c] > MAX_SAMPLES) $fatal(1, "tb_timing: too many samples");
      for (int m = 0; m < num_samples[c]; m++) begin
        if ($fscanf(fd, " %d %d", samples_re[c][m], samples_im[c][m]) != 2)
          $fatal(1, "tb_timing: bad sample %0d of channel %0d", m, c);
      end
    end
    $fclose(fd);
  endtask

  // On-time interpolants, with the index of the input sample that emitted them
  always @(posedge clk) begin
    if (rst_n && interp_valid && interp_tok.data_valid && interp_tok.strobe) begin
      automatic int c = int'(interp_tok.hdr.chan);
      if (num_syms[c] < MAX_SYMBOLS) begin
        sym_re[c][num_syms[c]] = real'(interp_tok.data.re) / 32768.0;
        sym_im[c][num_syms[c]] = real'(interp_tok.data.im) / 32768.0;
        sym_sample[c][num_syms[c]] = sent_sample[c][int'(interp_tok.hdr.beat)];
        num_syms[c]++;
      end
    end
    if (rst_n && tim_valid) last_integ[int'(tim_chan)] <= tim_integ;
    if (rst_n && clamp_valid) clamps[int'(clamp_chan)]++;
    if (rst_n && interp_valid && interp_tok.data_valid && interp_tok.strobe) begin
      lock_syms[int'(interp_tok.hdr.chan)]++;
    end
    if (rst_n && lock_valid) begin
      automatic int c = int'(lock.chan);
      if ((lock.good || lock.bad) && first_verdict[c] < 0) first_verdict[c] = lock_syms[c];
      if (sent[c] < noise_samples[c] && lock.good) noise_good[c]++;
      if (sent[c] < noise_samples[c] && lock.bad) noise_bad[c]++;
      if (sent[c] >= num_samples[c] - (num_samples[c] - noise_samples[c]) / 8) begin
        end_posts[c]++;
        if (lock.good) end_good[c]++;
      end
    end
  end

  // Slot s serves channel s mod 2. The tracking gear starts halfway.
  task automatic drive();
    int   slots = 0;
    int   done = 0;
    logic pulse;
    while (done < NUM_CHANNELS) begin
      int c = slots % NUM_CHANNELS;
      if (sent[c] >= track_sample[c]) loopctl[c].timing_track = 1'b1;
      if (c == 0 && sent[c] >= release_sample) begin
        tune[c].timing_limit = dh_interp_pkg::TIMING_LIMIT_RESET;
      end
      // channel 1 restarts where its signal starts, with its slot's first token
      pulse = (c == 1) && !restarted && (sent[c] >= noise_samples[c]);
      restarted |= pulse;
      if (pulse) begin
        lock_syms[c] = 0;
        first_verdict[c] = -1;
      end
      for (int b = 0; b < SLOT_BEATS; b++) begin
        logic valid = sent[c] < num_samples[c];
        restart <= (pulse && b == 0) ? 2'b10 : 2'b00;
        tok_valid <= 1'b1;
        tok <= '0;
        tok.hdr.chan <= chan_t'(c);
        tok.hdr.beat <= BEAT_W'(b);
        tok.hdr.first <= (b == 0);
        tok.hdr.last <= (b == SLOT_BEATS - 1);
        tok.data_valid <= valid;
        if (valid) begin
          tok.data.re <= SAMPLE_W'(samples_re[c][sent[c]]);
          tok.data.im <= SAMPLE_W'(samples_im[c][sent[c]]);
          sent_sample[c][b] = sent[c];
          sent[c]++;
        end
        @(posedge clk);
        tok_valid <= 1'b0;
        restart   <= '0;
        repeat (BEAT_CYCLES - 1) @(posedge clk);
      end
      if (c == NUM_CHANNELS - 1) begin
        done = 0;
        for (int k = 0; k < NUM_CHANNELS; k++) done += (sent[k] >= num_samples[k]) ? 1 : 0;
      end
      slots++;
    end
    // one more slot each so the last interpolants leave
    for (int s = 0; s < NUM_CHANNELS; s++) begin
      for (int b = 0; b < SLOT_BEATS; b++) begin
        tok_valid <= 1'b1;
        tok <= '0;
        tok.hdr.chan <= chan_t'((slots + s) % NUM_CHANNELS);
        tok.hdr.beat <= BEAT_W'(b);
        tok.hdr.first <= (b == 0);
        tok.hdr.last <= (b == SLOT_BEATS - 1);
        @(posedge clk);
        tok_valid <= 1'b0;
        repeat (BEAT_CYCLES - 1) @(posedge clk);
      end
    end
  endtask

  // Figures over the last quarter of the symbols: MER with QPSK decisions and
  // the scale taken from the mean magnitude, and strobes against the symbols
  // that the transmitter sent over the same input samples.
  task automatic check_channel(int c);
    int  first = num_syms[c] * 3 / 4;
    int  last = num_syms[c] - 2;
    real mag = 0.0;
    real err = 0.0;
    real ref_pow = 0.0;
    real scale;
    real mer;
    real expected;
    real integ_expected;
    real integ_got;
    for (int k = first; k <= last; k++) begin
      mag += (sym_re[c][k] < 0 ? -sym_re[c][k] : sym_re[c][k]);
      mag += (sym_im[c][k] < 0 ? -sym_im[c][k] : sym_im[c][k]);
    end
    scale = mag / (2.0 * real'(last - first + 1));
    for (int k = first; k <= last; k++) begin
      real d_re = sym_re[c][k] < 0 ? -scale : scale;
      real d_im = sym_im[c][k] < 0 ? -scale : scale;
      err += (sym_re[c][k] - d_re) ** 2 + (sym_im[c][k] - d_im) ** 2;
      ref_pow += d_re ** 2 + d_im ** 2;
    end
    mer = 10.0 * $log10(ref_pow / err);
    expected = real'(sym_sample[c][last] - sym_sample[c][first]) / period[c];
    integ_expected = 2.0 * 16777216.0 / period[c] - real'(ratio_word[c]);
    integ_got = real'(last_integ[c]);
    $display(
        "tb_timing: ch%0d MER %0.1f dB (limit %0.1f), %0d strobes for %0.2f symbols, integrator %0d (offset %0.0f), %0d clamped samples",
        c, mer, MER_LIMIT_DB, last - first, expected, last_integ[c], integ_expected, clamps[c]);
    if (mer < MER_LIMIT_DB) begin
      $error("tb_timing: channel %0d MER %0.1f dB", c, mer);
      errors++;
    end
    if (real'(last - first) > expected + 1.0 || real'(last - first) < expected - 1.0) begin
      $error("tb_timing: channel %0d %0d strobes for %0.2f symbols", c, last - first, expected);
      errors++;
    end
    if ((integ_got - integ_expected) ** 2 > (INTEG_TOLERANCE * integ_expected) ** 2) begin
      $error("tb_timing: channel %0d integrator %0.0f, offset %0.0f", c, integ_got, integ_expected);
      errors++;
    end
  endtask

  // The detector holds its verdict until a whole window has been seen, posts
  // no good verdict over noise alone, and is good over the last eighth of the
  // signal, in the tracking gear.
  task automatic check_lock(int c);
    $display(
        "tb_timing: ch%0d lock detector: first verdict after %0d on-time samples, noise posts %0d good %0d bad, last eighth %0d of %0d posts good",
        c, first_verdict[c], noise_good[c], noise_bad[c], end_good[c], end_posts[c]);
    if (first_verdict[c] >= 0 && first_verdict[c] < LOCK_WINDOW) begin
      $error("tb_timing: channel %0d verdict after %0d on-time samples", c, first_verdict[c]);
      errors++;
    end
    if (noise_good[c] != 0 || (noise_samples[c] > 0 && noise_bad[c] == 0)) begin
      $error("tb_timing: channel %0d over noise %0d good and %0d bad posts", c, noise_good[c],
             noise_bad[c]);
      errors++;
    end
    if (end_posts[c] == 0 || end_good[c] != end_posts[c]) begin
      $error("tb_timing: channel %0d %0d of %0d posts good at the end", c, end_good[c],
             end_posts[c]);
      errors++;
    end
  endtask

  task automatic start_state();
    tok_valid = 1'b0;
    tok = '0;
    restart = '0;
    restarted = 1'b0;
    lock_model_on = 1'b1;
    lock_sum = 0;
    lock_diff = 0;
    lock_count = 0;
    lock_kept = 0;
    lock_slot = 0;
    lock_beat = 0;
    expect_good.delete();
    expect_bad.delete();
    for (int k = 0; k < LOCK_SUBS; k++) begin
      kept_sum[k]  = 0;
      kept_diff[k] = 0;
    end
    pre_expect_re.delete();
    pre_expect_im.delete();
    for (int k = 0; k < PRE_TAPS; k++) begin
      pre_line_re[k] = 0;
      pre_line_im[k] = 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      mode[c] = '0;
      mode[c].order = QAM256;
      mode[c].ratio = RATIO_W'(ratio_word[c]);
      loopctl[c] = '0;
      loopctl[c].timing_enable = 1'b1;
      tune[c] = '0;
      tune[c].timing_acq = dh_interp_pkg::TIMING_GAIN_ACQ_RESET;
      tune[c].timing_trk = dh_interp_pkg::TIMING_GAIN_TRK_RESET;
      tune[c].timing_limit = dh_interp_pkg::TIMING_LIMIT_RESET;
      lock_syms[c] = 0;
      first_verdict[c] = -1;
      noise_good[c] = 0;
      noise_bad[c] = 0;
      end_posts[c] = 0;
      end_good[c] = 0;
      sent[c] = 0;
      num_syms[c] = 0;
      clamps[c] = 0;
      on_bound[c] = 0;
      reloads[c] = 0;
    end
  endtask

  // SEQUENCE
  initial begin
    string path;
    if (!$value$plusargs("loop=%s", path)) $fatal(1, "tb_timing: +loop=FILE missing");
    read_stimulus(path);
    pre_checked = 0;
    lock_checked = 0;
    release_sample = MAX_SAMPLES;
    start_state();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    drive();
    for (int c = 0; c < NUM_CHANNELS; c++) check_channel(c);
    for (int c = 0; c < NUM_CHANNELS; c++) check_lock(c);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      $display("tb_timing: ch%0d %0d reloads at the reset limit", c, reloads[c]);
    end
    if (pre_checked == 0) begin
      $error("tb_timing: no pre-filter output checked");
      errors++;
    end
    $display("tb_timing: %0d pre-filter outputs of channel 0 as the tap sum", pre_checked);
    $display("tb_timing: %0d lock posts of channel 0 as the model", lock_checked);
    if (lock_checked == 0 || expect_good.size() > 1) begin
      $error("tb_timing: %0d lock posts of channel 0 checked, %0d judged slots left", lock_checked,
             expect_good.size());
      errors++;
    end
    lock_checked = 0;

    // Channel 0 needs more than a limit below its offset allows, so its
    // integrator rests on the bound and is reloaded again and again. The
    // reset bound then returns, the loop locks, and the lock posts move from
    // bad to good as locked sub-windows replace the slipping ones.
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    start_state();
    tune[0].timing_limit = LIMIT_LOW;
    release_sample = LIMIT_RELEASE;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      num_samples[c]  = LIMIT_SAMPLES;
      track_sample[c] = LIMIT_SAMPLES;
    end
    rst_n <= 1'b1;
    drive();
    $display("tb_timing: limit case, ch0 %0d reloads, ch1 %0d", reloads[0], reloads[1]);
    $display("tb_timing: limit case, %0d lock posts of channel 0 as the model, %0d good at the end",
             lock_checked, end_good[0]);
    if (lock_checked == 0 || end_good[0] == 0) begin
      $error("tb_timing: no lock post of channel 0 checked in the limit case");
      errors++;
    end
    if (reloads[0] == 0) begin
      $error("tb_timing: channel 0 never reloaded below its offset");
      errors++;
    end
    $display(
        "tb_timing: %0d good verdicts, %0d of them on a count above zero, %0d next write-backs counted from zero",
        clears, clears_counted, clears_checked);
    if (clears_counted == 0 || clears_checked == 0) begin
      $error("tb_timing: no good verdict cleared a count above zero");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_timing: FAILED with %0d errors", errors);
    $display("tb_timing: PASSED");
    $finish;
  end

endmodule
