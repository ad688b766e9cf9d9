// Unit testbench of the interpolator and timing NCO at two channels.
module tb_interp;
  import dh_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int LATENCY = 14;
  localparam int MAX_BEATS = 4096;
  localparam int MAX_POSTS = 64;
  localparam int SETTLE = 24;  // outputs left out of the tone figures while the filter fills
  // Each summed product may carry a quarter LSB of weight and truncation error,
  // and the output rounding adds half an LSB.
  localparam real TOL_BASE_LSB = 2.0;
  localparam int RESTART_BEAT = 5;
  localparam real TOL_PER_SAMPLE_LSB = 0.25;
  localparam real INBAND_LIMIT_DB = -45.0;
  localparam real REJECT_LIMIT_DB = -35.0;
  localparam real PI = 3.14159265358979323846;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT
  logic [NUM_CHANNELS-1:0] restart;
  mode_t [NUM_CHANNELS-1:0] mode;
  loopctl_t [NUM_CHANNELS-1:0] loopctl;
  logic tok_valid;
  tok_t tok;
  logic out_valid;
  tok_t out_tok;
  logic tim_valid;
  chan_t tim_chan;
  logic signed [23:0] tim_prop;
  logic signed [23:0] tim_integ;
  logic clamp_valid;
  chan_t clamp_chan;

  dh_interp #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_restart    (restart),
      .i_mode       (mode),
      .i_loopctl    (loopctl),
      .i_tok_valid  (tok_valid),
      .i_tok        (tok),
      .o_tok_valid  (out_valid),
      .o_tok        (out_tok),
      .i_tim_valid  (tim_valid),
      .i_tim_chan   (tim_chan),
      .i_tim_prop   (tim_prop),
      .i_tim_integ  (tim_integ),
      .o_clamp_valid(clamp_valid),
      .o_clamp_chan (clamp_chan)
  );

  // CASE DATA
  typedef struct {
    logic valid;
    int   re;
    int   im;
    logic emit;
    logic strobe;
    logic clamp;
    real  exp_re;
    real  exp_im;
    int   count;
  } beat_t;

  typedef struct {
    int   slot;
    logic same_cycle;
    int   prop;
    int   integ;
  } post_t;

  beat_t beats[NUM_CHANNELS][MAX_BEATS];
  post_t posts[NUM_CHANNELS][MAX_POSTS];
  int num_posts[NUM_CHANNELS];
  int ratio_word[NUM_CHANNELS];
  int metric[NUM_CHANNELS];
  int restart_slot[NUM_CHANNELS];
  real tone_freq[NUM_CHANNELS];
  real tone_amp[NUM_CHANNELS];
  int num_beats;
  string case_name;

  int errors = 0;
  int fd;

  // CHECK STATE
  int sent_beats[NUM_CHANNELS];
  int recv_beats[NUM_CHANNELS];
  int sent_cycle[NUM_CHANNELS][MAX_BEATS];
  int outputs[NUM_CHANNELS];
  int skips[NUM_CHANNELS];
  int exp_skips[NUM_CHANNELS];
  int clamps[NUM_CHANNELS];
  int exp_clamps[NUM_CHANNELS];
  real err_pow[NUM_CHANNELS];
  real ref_pow[NUM_CHANNELS];
  real tone_err_pow[NUM_CHANNELS];
  real tone_ref_pow[NUM_CHANNELS];
  real worst_lsb[NUM_CHANNELS];
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "tb_interp: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real db(real num, real den);
    if (num <= 0.0) return -200.0;
    return 10.0 * $log10(num / den);
  endfunction

  // Position of output k in input samples for a channel started with phase 0,
  // with no phase step: s_k = k * 2^24 / ratio - 1.
  function automatic real out_position(int k, int ratio);
    return real'(k) * 16777216.0 / real'(ratio) - 1.0;
  endfunction

  task automatic read_case();
    int n;
    int c;
    string tag;
    n = $fscanf(fd, " case %s %d", case_name, num_beats);
    if (n != 2 || num_beats > MAX_BEATS) $fatal(1, "tb_interp: bad case header");
    for (c = 0; c < NUM_CHANNELS; c++) begin
      int enable;
      n = $fscanf(
          fd,
          " chan %d %d %d %f %f %d %d",
          ratio_word[c],
          enable,
          metric[c],
          tone_freq[c],
          tone_amp[c],
          restart_slot[c],
          num_posts[c]
      );
      if (n != 7 || num_posts[c] > MAX_POSTS) $fatal(1, "tb_interp: bad channel line");
      mode[c] = '0;
      mode[c].ratio = RATIO_W'(ratio_word[c]);
      loopctl[c] = '0;
      loopctl[c].timing_enable = enable[0];
      for (int p = 0; p < num_posts[c]; p++) begin
        int same;
        n = $fscanf(fd, " post %d %d %d %d", posts[c][p].slot, same, posts[c][p].prop,
                    posts[c][p].integ);
        if (n != 4) $fatal(1, "tb_interp: bad post line");
        posts[c][p].same_cycle = same[0];
      end
    end
    for (c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < num_beats; b++) begin
        int v, e, s, k;
        n = $fscanf(
            fd,
            " %d %d %d %d %d %d %f %f %d",
            v,
            beats[c][b].re,
            beats[c][b].im,
            e,
            s,
            k,
            beats[c][b].exp_re,
            beats[c][b].exp_im,
            beats[c][b].count
        );
        if (n != 9) $fatal(1, "tb_interp: bad beat line %0d of channel %0d", b, c);
        beats[c][b].valid  = v[0];
        beats[c][b].emit   = e[0];
        beats[c][b].strobe = s[0];
        beats[c][b].clamp  = k[0];
      end
    end
  endtask

  // BEAT SOURCE
  // Slot s serves channel s mod 2, one token every third cycle from the first
  // cycle after reset.
  task automatic drive_case();
    int slots = NUM_CHANNELS * (num_beats / SLOT_BEATS + 2);
    // Two empty slots per channel follow the data, and six beats of one more
    // slot let the last of them leave the pipeline with the beat source running.
    for (int slot = 0; slot <= slots; slot++) begin
      int c = slot % NUM_CHANNELS;
      int other = (c + 1) % NUM_CHANNELS;
      int chan_slot = slot / NUM_CHANNELS;
      for (int b = 0; b < ((slot == slots) ? 6 : SLOT_BEATS); b++) begin
        int index = chan_slot * SLOT_BEATS + b;
        beat_t bt = (index < num_beats) ? beats[c][index] : empty_beat();
        for (int k = 0; k < BEAT_CYCLES; k++) begin
          tok_valid <= (k == 0);
          tim_valid <= 1'b0;
          restart   <= '0;
          // a restart in the slot before the one that starts fresh
          if (k == 0 && b == RESTART_BEAT && chan_slot == restart_slot[c] - 1) restart[c] <= 1'b1;
          if (k == 0) begin
            tok <= '0;
            tok.hdr.chan <= chan_t'(c);
            tok.hdr.beat <= BEAT_W'(b);
            tok.hdr.first <= (b == 0);
            tok.hdr.last <= (b == SLOT_BEATS - 1);
            tok.data_valid <= bt.valid;
            tok.data.re <= SAMPLE_W'(bt.re);
            tok.data.im <= SAMPLE_W'(bt.im);
          end
          // posts for the other channel's next slot go in during this slot, from beat 2
          if (b >= 2 && k == 1) post_in_slot(other, (slot + 1) / NUM_CHANNELS, b - 2, 1'b0);
          // Posts flagged same-cycle go in one cycle ahead of the other channel's
          // first token, so the registered post meets the clear of its sum.
          if (b == SLOT_BEATS - 1 && k == BEAT_CYCLES - 1) begin
            post_in_slot(other, (slot + 1) / NUM_CHANNELS, 0, 1'b1);
          end
          @(posedge clk);
        end
      end
    end
    tok_valid <= 1'b0;
    tim_valid <= 1'b0;
    restart   <= '0;
  endtask

  function automatic beat_t empty_beat();
    beat_t bt;
    bt.valid = 1'b0;
    bt.re = 0;
    bt.im = 0;
    bt.emit = 1'b0;
    bt.strobe = 1'b0;
    bt.clamp = 1'b0;
    bt.exp_re = 0.0;
    bt.exp_im = 0.0;
    bt.count = 0;
    return bt;
  endfunction

  task automatic post_in_slot(int c, int chan_slot, int index, logic same_cycle);
    int seen = 0;
    for (int p = 0; p < num_posts[c]; p++) begin
      if (posts[c][p].slot == chan_slot && posts[c][p].same_cycle == same_cycle) begin
        if (seen == index) begin
          tim_valid <= 1'b1;
          tim_chan  <= chan_t'(c);
          tim_prop  <= 24'(posts[c][p].prop);
          tim_integ <= 24'(posts[c][p].integ);
        end
        seen++;
      end
    end
  endtask

  // OUTPUT CHECK
  always @(posedge clk) begin
    if (rst_n && tok_valid) begin
      automatic int c = int'(tok.hdr.chan);
      sent_cycle[c][sent_beats[c]] = cycle;
      sent_beats[c]++;
    end
    if (rst_n && out_valid) begin
      automatic int c = int'(out_tok.hdr.chan);
      automatic int b = (c < NUM_CHANNELS) ? recv_beats[c] : 0;
      automatic beat_t bt = (b < num_beats) ? beats[c%NUM_CHANNELS][b] : empty_beat();
      if (c >= NUM_CHANNELS || b >= num_beats + 2 * SLOT_BEATS + 6) begin
        $error("tb_interp: %s: unexpected output token of channel %0d", case_name, c);
        errors++;
      end else begin
        if (cycle - sent_cycle[c][b] != LATENCY) begin
          $error("tb_interp: %s: channel %0d beat %0d latency %0d", case_name, c, b,
                 cycle - sent_cycle[c][b]);
          errors++;
        end
        if (out_tok.hdr.beat != BEAT_W'(b % SLOT_BEATS) || out_tok.hdr.first != (b % SLOT_BEATS == 0))
        begin
          $error("tb_interp: %s: channel %0d beat %0d header out of order", case_name, c, b);
          errors++;
        end
        if (out_tok.data_valid != bt.emit || out_tok.strobe != bt.strobe) begin
          $error("tb_interp: %s: channel %0d beat %0d valid %0b strobe %0b, model %0b %0b",
                 case_name, c, b, out_tok.data_valid, out_tok.strobe, bt.emit, bt.strobe);
          errors++;
        end
        if (bt.valid && !bt.emit) exp_skips[c]++;
        if (bt.valid && !out_tok.data_valid) skips[c]++;
        if (bt.clamp) exp_clamps[c]++;
        if (out_tok.data_valid && bt.emit) check_value(c, b, bt);
        recv_beats[c]++;
      end
    end
    if (rst_n && clamp_valid) clamps[int'(clamp_chan)]++;
  end

  task automatic check_value(int c, int b, beat_t bt);
    real got_re = real'(out_tok.data.re) / 32768.0;
    real got_im = real'(out_tok.data.im) / 32768.0;
    real d_re = got_re - bt.exp_re;
    real d_im = got_im - bt.exp_im;
    real lsb = (abs_real(d_re) > abs_real(d_im) ? abs_real(d_re) : abs_real(d_im)) * 32768.0;
    int  k = outputs[c];
    if (lsb > worst_lsb[c]) worst_lsb[c] = lsb;
    if (lsb > TOL_BASE_LSB + TOL_PER_SAMPLE_LSB * real'(bt.count)) begin
      $error("tb_interp: %s: channel %0d beat %0d got (%0d, %0d), model (%f, %f)", case_name, c, b,
             out_tok.data.re, out_tok.data.im, bt.exp_re * 32768.0, bt.exp_im * 32768.0);
      errors++;
    end
    err_pow[c] += d_re * d_re + d_im * d_im;
    ref_pow[c] += bt.exp_re * bt.exp_re + bt.exp_im * bt.exp_im;

    // Tone figures against the ideal tone at the documented output position.
    // The first emitted output is k = -4.
    if (k >= SETTLE) begin
      real pos = out_position(k - 4, ratio_word[c]);
      real ideal_re = tone_amp[c] * $cos(2.0 * PI * tone_freq[c] * pos + phase0(c));
      real ideal_im = tone_amp[c] * $sin(2.0 * PI * tone_freq[c] * pos + phase0(c));
      if (metric[c] == 1) begin
        tone_err_pow[c] += (got_re - ideal_re) ** 2 + (got_im - ideal_im) ** 2;
        tone_ref_pow[c] += ideal_re ** 2 + ideal_im ** 2;
      end else if (metric[c] == 2) begin
        tone_err_pow[c] += got_re ** 2 + got_im ** 2;
        tone_ref_pow[c] += tone_amp[c] ** 2;
      end
    end
    outputs[c]++;
  endtask

  // Phase of the tone at input sample 0, from its first sample
  function automatic real phase0(int c);
    int b = 0;
    while (!beats[c][b].valid) b++;
    return $atan2(real'(beats[c][b].im), real'(beats[c][b].re));
  endfunction

  task automatic report_case();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (recv_beats[c] < num_beats + 2 * SLOT_BEATS) begin
        $error("tb_interp: %s: channel %0d returned %0d of %0d beats", case_name, c, recv_beats[c],
               num_beats + 2 * SLOT_BEATS);
        errors++;
      end
      if (skips[c] != exp_skips[c]) begin
        $error("tb_interp: %s: channel %0d skipped %0d samples, model %0d", case_name, c, skips[c],
               exp_skips[c]);
        errors++;
      end
      if (clamps[c] != exp_clamps[c]) begin
        $error("tb_interp: %s: channel %0d clamp status %0d times, model %0d", case_name, c,
               clamps[c], exp_clamps[c]);
        errors++;
      end
      $display(
          "tb_interp: %s ch%0d ratio %0d outputs %0d skips %0d clamps %0d model error %0.1f dB worst %0.2f LSB",
          case_name, c, ratio_word[c], outputs[c], skips[c], clamps[c], db(err_pow[c], ref_pow[c]),
          worst_lsb[c]);
      if (metric[c] == 1) begin
        real fig = db(tone_err_pow[c], tone_ref_pow[c]);
        $display("tb_interp: %s ch%0d in-band error %0.1f dB (limit %0.1f)", case_name, c, fig,
                 INBAND_LIMIT_DB);
        if (fig > INBAND_LIMIT_DB) begin
          $error("tb_interp: %s: channel %0d in-band error %0.1f dB", case_name, c, fig);
          errors++;
        end
      end else if (metric[c] == 2) begin
        real fig = db(tone_err_pow[c], tone_ref_pow[c]);
        $display("tb_interp: %s ch%0d out-of-band tone at output %0.1f dB (limit %0.1f)",
                 case_name, c, fig, REJECT_LIMIT_DB);
        if (fig > REJECT_LIMIT_DB) begin
          $error("tb_interp: %s: channel %0d rejection only %0.1f dB", case_name, c, -fig);
          errors++;
        end
      end
    end
    if (case_name.substr(0, 3) == "skip" && (skips[0] == 0 || skips[1] == 0)) begin
      $error("tb_interp: skip case without a skip");
      errors++;
    end
    if (case_name.substr(0, 4) == "clamp" && (clamps[0] == 0 || clamps[1] == 0)) begin
      $error("tb_interp: clamp case without clamp status");
      errors++;
    end
  endtask

  // SEQUENCE
  initial begin
    string path;
    int num_cases;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "tb_interp: +vectors=FILE missing");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_interp: cannot open %s", path);
    if ($fscanf(fd, " %d", num_cases) != 1) $fatal(1, "tb_interp: bad vector file");

    tok_valid = 1'b0;
    tok = '0;
    tim_valid = 1'b0;
    tim_chan = '0;
    tim_prop = '0;
    tim_integ = '0;
    restart = '0;
    mode = '0;
    loopctl = '0;

    rst_n <= 1'b0;
    for (int n = 0; n < num_cases; n++) begin
      read_case();
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        sent_beats[c] = 0;
        recv_beats[c] = 0;
        outputs[c] = 0;
        skips[c] = 0;
        exp_skips[c] = 0;
        clamps[c] = 0;
        exp_clamps[c] = 0;
        err_pow[c] = 0.0;
        ref_pow[c] = 0.0;
        tone_err_pow[c] = 0.0;
        tone_ref_pow[c] = 0.0;
        worst_lsb[c] = 0.0;
      end
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      drive_case();
      rst_n <= 1'b0;
      @(posedge clk);
      report_case();
    end
    $fclose(fd);
    if (errors != 0) $fatal(1, "tb_interp: FAILED with %0d errors", errors);
    $display("tb_interp: PASSED %0d cases", num_cases);
    $finish;
  end

endmodule
