// Self-checking testbench of the scheduler against a queue model of its FIFO rules.
module dh_sched_tb #(
    parameter int NUM_CHANNELS = 8
);
  import dh_pkg::*;

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int PERIOD = BEAT_CYCLES * NUM_CHANNELS;  // cycles per sample of one channel
  localparam int FRAME = SLOT_CYCLES * NUM_CHANNELS;
  localparam int BOUND = 8;  // cadence bound in samples
  localparam int EARLY_MAX = -(BOUND - 1) * PERIOD;  // offsets of a sample from its line, cycles
  localparam int LATE_MAX = BOUND * PERIOD - PERIOD / 2;
  // Random walks on every channel can queue a beat at the port for more than
  // half a sample period, so they keep a full period from the late end.
  localparam int WALK_LATE_MAX = BOUND * PERIOD - PERIOD;
  localparam int WATCHDOG = 3_000_000;

  typedef enum int {
    SRC_OFF,
    SRC_STEADY,  // on its line plus the offset
    SRC_WALK,  // random walk of the offset within the bound
    SRC_RAMP  // offset moves towards its target
  } src_mode_e;

  // DUT
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      s_tvalid = 1'b0;
  logic                      s_tready;
  logic   [            31:0] s_tdata = '0;
  logic   [        CH_W-1:0] s_tdest = '0;
  logic   [NUM_CHANNELS-1:0] enable = '0;
  logic   [NUM_CHANNELS-1:0] restart = '0;
  logic                      tok_valid;
  tok_t                      tok;
  epoch_t [NUM_CHANNELS-1:0] epoch;
  logic                      drop_valid;
  chan_t                     drop_chan;
  logic                      err_valid;
  chan_t                     err_chan;

  always #5 clk = !clk;

  dh_sched #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_tvalid      (s_tvalid),
      .o_s_tready      (s_tready),
      .i_s_tdata       (s_tdata),
      .i_s_tdest       (s_tdest),
      .i_enable        (enable),
      .i_restart       (restart),
      .o_tok_valid     (tok_valid),
      .o_tok           (tok),
      .o_epoch         (epoch),
      .o_drop_valid    (drop_valid),
      .o_drop_chan     (drop_chan),
      .o_fifo_err_valid(err_valid),
      .o_fifo_err_chan (err_chan)
  );

  // BOOKKEEPING
  int now = 0;
  int errors = 0;
  int drops[NUM_CHANNELS];
  int fifo_errs[NUM_CHANNELS];
  int discards[NUM_CHANNELS];
  int pushes[NUM_CHANNELS];
  int pops[NUM_CHANNELS];
  int bound_misses = 0;
  int err_collisions = 0;  // overflow report and underflow in one cycle
  int start_level_min = FIFO_DEPTH;  // slot-start levels of running channels within the bound
  int start_level_max = 0;
  bit checking = 1'b0;
  int release_cycle = -1;
  int first_tok_cycle = -1;
  bit reset_d = 1'b1;

  task automatic fail(string msg);
    errors++;
    $error("%s (cycle %0d)", msg, now);
  endtask

  // Samples carry an invertible tag of channel and sequence number, so a lost,
  // doubled or reordered sample cannot match by chance.
  function automatic logic [23:0] sample_tag(int chan, int seq);
    return 24'(seq * 32'h009E_3779 + chan * 32'h005B_D1E9);
  endfunction

  // SOURCE
  src_mode_e src_mode[NUM_CHANNELS];
  int src_line[NUM_CHANNELS];  // planned time of sample 0 with zero offset
  int src_seq[NUM_CHANNELS];  // next sample to send
  int src_offset[NUM_CHANNELS];  // cycles, negative is early
  int src_target[NUM_CHANNELS];
  int src_step[NUM_CHANNELS];  // offset change per sample while ramping
  bit src_bounded[NUM_CHANNELS];  // check the cadence bound on every accepted sample
  int src_due[NUM_CHANNELS];
  int manual_cycle[$];  // beats placed at exact cycles, ahead of the sources
  int manual_chan[$];

  function automatic int due_time(int c);
    return src_line[c] + int'(src_seq[c]) * PERIOD + src_offset[c];
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  task automatic src_advance(int c);
    int step;
    src_seq[c]++;
    case (src_mode[c])
      SRC_WALK: begin
        step = int'($urandom_range(PERIOD)) - PERIOD / 2;
        src_offset[c] =
            clamp(src_offset[c] + step, src_target[c] - PERIOD * 2, src_target[c] + PERIOD * 2);
        src_offset[c] = clamp(src_offset[c], EARLY_MAX, WALK_LATE_MAX);
      end
      SRC_RAMP: begin
        if (src_offset[c] > src_target[c]) begin
          src_offset[c] = (src_offset[c] - src_step[c] < src_target[c]) ? src_target[c]
                                                                        : src_offset[c] - src_step[c];
        end else begin
          src_offset[c] = (src_offset[c] + src_step[c] > src_target[c]) ? src_target[c]
                                                                        : src_offset[c] + src_step[c];
        end
      end
      default: ;
    endcase
    src_due[c] = due_time(c);
  endtask

  // Starts channel c on a line whose first sample comes at cycle first_at.
  task automatic src_start(int c, int first_at, int offset, src_mode_e mode, bit bounded);
    src_mode[c] = mode;
    src_offset[c] = offset;
    src_target[c] = offset;
    src_step[c] = PERIOD / 2;
    src_seq[c] = 0;
    src_line[c] = first_at - offset;
    src_bounded[c] = bounded;
    src_due[c] = due_time(c);
  endtask

  task automatic src_ramp(int c, int target, int step, bit bounded);
    src_mode[c] = SRC_RAMP;
    src_target[c] = target;
    src_step[c] = step;
    src_bounded[c] = bounded;
  endtask

  // Moves the line under a channel so that its present offset counts as zero
  task automatic src_rebase(int c);
    src_line[c] += src_offset[c];
    src_offset[c] = 0;
    src_target[c] = 0;
  endtask

  // MODEL
  logic [23:0] model_q[NUM_CHANNELS][$];
  bit model_running[NUM_CHANNELS];
  bit model_overflow[NUM_CHANNELS];
  epoch_t model_epoch[NUM_CHANNELS];
  bit enable_d[NUM_CHANNELS];
  bit restart_d[NUM_CHANNELS];
  bit in_valid_d;
  int in_chan_d;
  logic [23:0] in_sample_d;
  int cyc;
  bit slot_pop;
  bit under_pend;
  int under_chan;
  bit pipe_valid[2];
  tok_t pipe_tok[2];
  logic exp_tok_valid;
  tok_t exp_tok;
  logic exp_drop_valid;
  int exp_drop_chan;
  logic exp_err_valid;
  int exp_err_chan;
  epoch_t exp_epoch[NUM_CHANNELS];
  bit exp_known = 1'b0;

  task automatic model_reset();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      model_q[c].delete();
      model_running[c] = 1'b0;
      model_overflow[c] = 1'b0;
      model_epoch[c] = '0;
      enable_d[c] = 1'b0;
      restart_d[c] = 1'b0;
      exp_epoch[c] = '0;
    end
    in_valid_d = 1'b0;
    cyc = 0;
    slot_pop = 1'b0;
    under_pend = 1'b0;
    pipe_valid = '{default: 1'b0};
    exp_tok_valid = 1'b0;
    exp_drop_valid = 1'b0;
    exp_err_valid = 1'b0;
    exp_known = 1'b1;
  endtask

  function automatic tok_t make_tok(int chan, int beat, epoch_t ep, bit valid, logic [23:0] sample);
    tok_t t;
    t = '0;
    t.hdr.chan = chan_t'(chan);
    t.hdr.epoch = ep;
    t.hdr.beat = BEAT_W'(beat);
    t.hdr.first = (beat == 0);
    t.hdr.last = (beat == SLOT_BEATS - 1);
    t.data_valid = valid;
    if (valid) begin
      t.data.re = SAMPLE_W'(signed'(sample[11:0]));
      t.data.im = SAMPLE_W'(signed'(sample[23:12]));
    end
    return t;
  endfunction

  // One clock cycle of the documented rules, from the inputs of this cycle.
  task automatic model_step(bit accepted, int in_chan, logic [23:0] in_sample);
    bit flush[NUM_CHANNELS];
    int level[NUM_CHANNELS];
    bit over_report;
    int over_chan;
    bit under_now;
    int slot_chan;
    int beat;
    bit pop;
    logic [23:0] popped;
    bit push;
    int discard;
    bit was_overflow[NUM_CHANNELS];

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      flush[c] = restart_d[c] || !enable_d[c];
      level[c] = model_q[c].size();
      was_overflow[c] = model_overflow[c];
    end

    // beat accepted last cycle
    push = 1'b0;
    over_report = 1'b0;
    over_chan = in_chan_d;
    exp_drop_valid = 1'b0;
    exp_drop_chan = in_chan_d;
    if (in_valid_d) begin
      if (flush[in_chan_d]) begin
        exp_drop_valid = 1'b1;
      end else if (level[in_chan_d] >= FIFO_DEPTH) begin
        exp_drop_valid = 1'b1;
        over_report = !model_overflow[in_chan_d];
        model_overflow[in_chan_d] = 1'b1;
      end else begin
        push = 1'b1;
      end
    end

    // slot table
    slot_chan = int'((cyc / BEAT_CYCLES) / SLOT_BEATS) % NUM_CHANNELS;
    beat = int'(cyc / BEAT_CYCLES) % SLOT_BEATS;
    under_now = 1'b0;
    pop = 1'b0;
    if (flush[slot_chan]) begin
      slot_pop = 1'b0;
    end else if ((cyc % BEAT_CYCLES == 0) && (beat == 0)) begin
      if (was_overflow[slot_chan]) begin
        discard = (level[slot_chan] - FIFO_WATERMARK) & ~1;
        repeat (discard) void'(model_q[slot_chan].pop_front());
        discards[slot_chan] += discard;
        model_overflow[slot_chan] = 1'b0;
        model_running[slot_chan] = 1'b1;
        slot_pop = 1'b1;
      end else if (model_running[slot_chan]) begin
        if (src_bounded[slot_chan]) begin
          if (level[slot_chan] < start_level_min) start_level_min = level[slot_chan];
          if (level[slot_chan] > start_level_max) start_level_max = level[slot_chan];
        end
        under_now = (level[slot_chan] < SLOT_BEATS);
        model_running[slot_chan] = !under_now;
        slot_pop = !under_now;
      end else begin
        model_running[slot_chan] = (level[slot_chan] >= FIFO_WATERMARK);
        slot_pop = model_running[slot_chan];
      end
    end

    if (cyc % BEAT_CYCLES == 0) begin
      pop = slot_pop;
      popped = '0;
      if (pop) begin
        if (model_q[slot_chan].size() == 0) begin
          fail($sformatf("model: pop from empty FIFO %0d", slot_chan));
        end else begin
          popped = model_q[slot_chan].pop_front();
          pops[slot_chan]++;
        end
      end
      pipe_tok[0]   = make_tok(slot_chan, beat, model_epoch[slot_chan], pop, popped);
      pipe_valid[0] = 1'b1;
    end else begin
      pipe_valid[0] = 1'b0;
    end

    if (push) begin
      model_q[in_chan_d].push_back(in_sample_d);
      pushes[in_chan_d]++;
    end

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (flush[c]) begin
        model_q[c].delete();
        model_running[c]  = 1'b0;
        model_overflow[c] = 1'b0;
      end
      if (restart[c] || (enable_d[c] && !enable[c])) begin
        model_epoch[c]++;
      end
      exp_epoch[c] = model_epoch[c];
    end

    // error reports, overflow first
    if (over_report) begin
      exp_err_valid = 1'b1;
      exp_err_chan  = over_chan;
      if (!under_pend) begin
        under_chan = slot_chan;
      end
      under_pend = under_pend || under_now;
    end else if (under_pend) begin
      exp_err_valid = 1'b1;
      exp_err_chan = under_chan;
      under_pend = under_now;
      under_chan = slot_chan;
    end else begin
      exp_err_valid = under_now;
      exp_err_chan  = slot_chan;
    end
    if (over_report) fifo_errs[over_chan]++;
    if (over_report && under_now) err_collisions++;
    if (under_now) fifo_errs[slot_chan]++;
    if (exp_drop_valid) drops[in_chan_d]++;

    // token pipeline: decision, RAM read, output
    exp_tok_valid = pipe_valid[1];
    exp_tok = pipe_tok[1];
    pipe_valid[1] = pipe_valid[0];
    pipe_tok[1] = pipe_tok[0];

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      enable_d[c]  = enable[c];
      restart_d[c] = restart[c];
    end
    in_valid_d  = accepted;
    in_chan_d   = in_chan;
    in_sample_d = in_sample;
    cyc++;
  endtask

  // CLOCK EDGE
  always @(posedge clk) begin
    bit accepted;
    int acc_chan;
    int best;
    int seq_time;
    logic [23:0] tag;

    now++;
    if (now > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end

    // outputs of the cycle that ends here
    if (s_tready !== (rst_n && !reset_d))
      fail("tready not high exactly from the second cycle out of reset");
    if (checking && exp_known) begin
      if (tok_valid !== exp_tok_valid) begin
        fail($sformatf("tok_valid %b, model %b", tok_valid, exp_tok_valid));
      end else if (tok_valid && (tok !== exp_tok)) begin
        fail($sformatf(
             "token %h, model %h (chan %0d beat %0d)",
             tok,
             exp_tok,
             exp_tok.hdr.chan,
             exp_tok.hdr.beat
             ));
      end
      if (drop_valid !== exp_drop_valid || (drop_valid && drop_chan !== chan_t'(exp_drop_chan))) begin
        fail($sformatf(
             "drop %b/%0d, model %b/%0d", drop_valid, drop_chan, exp_drop_valid, exp_drop_chan));
      end
      if (err_valid !== exp_err_valid || (err_valid && err_chan !== chan_t'(exp_err_chan))) begin
        fail($sformatf(
             "fifo error %b/%0d, model %b/%0d", err_valid, err_chan, exp_err_valid, exp_err_chan));
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (epoch[c] !== exp_epoch[c]) begin
          fail($sformatf("epoch of channel %0d is %0d, model %0d", c, epoch[c], exp_epoch[c]));
        end
      end
    end
    if (tok_valid && first_tok_cycle < 0 && release_cycle >= 0) begin
      first_tok_cycle = now - 1 - release_cycle;
    end

    // model
    accepted = s_tvalid && s_tready;
    acc_chan = int'(s_tdest);
    if (rst_n && reset_d) begin
      release_cycle   = now - 1;
      first_tok_cycle = -1;
    end
    reset_d = !rst_n;
    if (!rst_n) begin
      model_reset();
      checking <= 1'b1;
    end else begin
      model_step(accepted, acc_chan, {s_tdata[27:16], s_tdata[11:0]});
    end

    // cadence bound, on the cycle number in which the beat was accepted
    if (accepted && src_bounded[acc_chan]) begin
      seq_time = (now - 1) - src_line[acc_chan];
      if ((int'(src_seq[acc_chan] + 1) * PERIOD - seq_time > BOUND * PERIOD)
          || (int'(src_seq[acc_chan]) * PERIOD - seq_time < -BOUND * PERIOD)) begin
        bound_misses++;
        fail(
            $sformatf(
            "stimulus: channel %0d sample %0d beyond the cadence bound", acc_chan, src_seq[acc_chan]
            ));
      end
    end

    // source: next beat, or hold the one not taken
    if (accepted) src_advance(acc_chan);
    if (!s_tvalid || accepted) begin
      best = -1;
      if (manual_cycle.size() != 0 && manual_cycle[0] <= now) begin
        best = manual_chan.pop_front();
        void'(manual_cycle.pop_front());
      end
      if (best < 0)
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (src_mode[c] != SRC_OFF && src_due[c] <= now) begin
            if (best < 0 || src_due[c] < src_due[best]) best = c;
          end
        end
      if (best >= 0) begin
        s_tvalid <= 1'b1;
        s_tdest  <= CH_W'(best);
        tag = sample_tag(best, src_seq[best]);
        s_tdata <= {4'($urandom), tag[23:12], 4'($urandom), tag[11:0]};
      end else begin
        s_tvalid <= 1'b0;
        s_tdata  <= $urandom;
      end
    end
  end

  // SEQUENCE HELPERS
  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic clear_counts();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      drops[c] = 0;
      fifo_errs[c] = 0;
      discards[c] = 0;
    end
  endtask

  function automatic int total(int counts[NUM_CHANNELS]);
    int sum = 0;
    foreach (counts[c]) sum += counts[c];
    return sum;
  endfunction

  task automatic expect_clean(string phase);
    if (total(drops) != 0 || total(fifo_errs) != 0 || total(discards) != 0) begin
      fail($sformatf(
           "%s: %0d drops, %0d FIFO errors, %0d discards where none were due",
           phase,
           total(
               drops
           ),
           total(
               fifo_errs
           ),
           total(
               discards
           )
           ));
    end
  endtask

  task automatic all_off();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      src_mode[c] = SRC_OFF;
      src_bounded[c] = 1'b0;
    end
  endtask

  // Holds the reset until a beat is waiting, releases it at a falling edge
  // and checks that the beat waits out the first cycle after the reset and is
  // taken in the second.
  task automatic block_reset(int length);
    int chan;
    int seen;
    rst_n <= 1'b0;
    cycles(length);
    @(negedge clk);
    while (!s_tvalid) @(negedge clk);
    chan  = int'(s_tdest);
    seen  = src_seq[chan];
    rst_n = 1'b1;
    @(negedge clk);
    if (src_seq[chan] != seen) fail("beat taken in the first cycle after reset");
    @(negedge clk);
    if (src_seq[chan] != seen + 1)
      fail("beat waiting at the end of reset not taken in the second cycle");
  endtask

  // Cycle, counted like now, at which the slot of channel c starts next after cycle t
  function automatic int next_slot_start(int c, int t);
    int base;
    base = release_cycle + int'(c) * SLOT_CYCLES;
    if (t <= base) return base;
    return base + ((t - base + FRAME - 1) / FRAME) * FRAME;
  endfunction

  // TESTS
  // First beat in the first cycle after reset; first token two cycles after release.
  task automatic test_reset_start();
    all_off();
    enable <= '1;
    src_start(0, now, 0, SRC_STEADY, 1'b0);
    block_reset(4);
    cycles(4);
    @(negedge clk);
    if (first_tok_cycle != 2) begin
      fail($sformatf("reset test: first token %0d cycles after release, expected 2", first_tok_cycle
           ));
    end
    all_off();
    cycles(2 * FRAME);
  endtask

  // Enable at every phase of the frame, then swing the source over the whole
  // bound, once towards early and once towards late.
  task automatic test_enable_phases();
    int phase;
    int first_at;
    bit swing;
    for (int pass = 0; pass < 2; pass++) begin
      swing = (pass == 1);
      for (int round = 0; round < FRAME / NUM_CHANNELS; round++) begin
        all_off();
        enable <= '0;
        cycles(4);
        clear_counts();
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          phase = round * NUM_CHANNELS + c;
          first_at = next_slot_start(c, now + 8) + phase;
          src_start(c, first_at, swing ? EARLY_MAX : LATE_MAX, SRC_STEADY, 1'b1);
        end
        enable <= '1;
        cycles(6 * FRAME);
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (!model_running[c]) fail($sformatf("enable phases: channel %0d did not start", c));
          src_ramp(c, swing ? LATE_MAX : EARLY_MAX, PERIOD / 2, 1'b1);
        end
        cycles(5 * FRAME);
        expect_clean($sformatf("enable phases, swing %0d, round %0d", swing, round));
      end
    end
    all_off();
  endtask

  // Random walk over the bound on every channel
  task automatic test_long_run(int frames);
    all_off();
    enable <= '0;
    cycles(4);
    enable <= '1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      src_start(c, now + 2 + $urandom_range(FRAME), 0, SRC_WALK, 1'b1);
      src_target[c] = int'($urandom_range(2)) * PERIOD - PERIOD;
    end
    cycles(4 * FRAME);
    clear_counts();
    for (int f = 0; f < frames; f++) begin
      if (f % 16 == 0) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          src_target[c] = clamp(
              int'($urandom_range(
                  12 * PERIOD
              )) - 6 * PERIOD,
              EARLY_MAX + 2 * PERIOD,
              LATE_MAX - 2 * PERIOD
          );
        end
      end
      cycles(FRAME);
    end
    expect_clean("long run");
  endtask

  // A burst and a gap beyond the bound on one channel; counted, then clean again
  task automatic test_beyond_bound();
    int victim;
    victim = $urandom_range(NUM_CHANNELS - 1);
    test_long_run(8);
    clear_counts();

    src_ramp(victim, -40 * PERIOD, PERIOD - 1, 1'b0);
    cycles(6 * FRAME);
    if (fifo_errs[victim] == 0 || drops[victim] == 0 || discards[victim] == 0) begin
      fail($sformatf(
           "burst: channel %0d had %0d errors, %0d drops, %0d discards",
           victim,
           fifo_errs[victim],
           drops[victim],
           discards[victim]
           ));
    end
    src_rebase(victim);
    src_mode[victim] = SRC_WALK;
    cycles(4 * FRAME);

    src_ramp(victim, 40 * PERIOD, 3 * PERIOD, 1'b0);
    cycles(12 * FRAME);
    if (fifo_errs[victim] < 2) begin
      fail($sformatf("gap: channel %0d reported no underflow", victim));
    end
    src_rebase(victim);
    src_mode[victim] = SRC_WALK;
    cycles(4 * FRAME);
    $display(
        "sched %0d channels: channel %0d beyond the bound: %0d FIFO errors, %0d drops, %0d discarded",
        NUM_CHANNELS, victim, fifo_errs[victim], drops[victim], discards[victim]);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (c != victim && (drops[c] != 0 || fifo_errs[c] != 0)) begin
        fail($sformatf("beyond bound: bystander channel %0d disturbed", c));
      end
    end

    // recovered: a clean stretch within the bound of the new line
    clear_counts();
    src_bounded[victim] = 1'b1;
    cycles(16 * FRAME);
    expect_clean("after the beyond-bound events");
  endtask

  // An overflow report of channel 0 in the cycle of an underflow of channel 1,
  // with every beat placed by hand. Channel 1 gets 40 samples, so it starts
  // with 40 and underflows with 8 two frames later. Channel 0 idles at 31 and
  // fills up behind its slot start, and one more beat meets the full FIFO in
  // the slot-start cycle of channel 1. From 4 channels on, channel 2 does the
  // same one cycle later, so the underflow waits behind two reports.
  task automatic place(int chan, int first, int count);
    for (int i = 0; i < count; i++) begin
      manual_cycle.push_back(first + i);
      manual_chan.push_back(chan);
    end
  endtask

  task automatic test_error_collision();
    int base;
    int errs_before;
    bit third;
    third = (NUM_CHANNELS >= 4);
    all_off();
    enable <= '0;
    cycles(4);
    enable <= '1;
    cycles(2);
    clear_counts();
    errs_before = err_collisions;
    base = next_slot_start(0, now + 2 * FRAME);
    place(1, base - 45, 40);
    place(0, base + FRAME + 1, 31);
    if (third) begin
      place(2, base + FRAME + 40, 31);
      place(2, base + FRAME + 2 * SLOT_CYCLES + 1, 33);
    end
    place(0, base + 2 * FRAME + 1, 33);
    place(0, base + 2 * FRAME + SLOT_CYCLES - 1, 1);
    if (third) place(2, base + 2 * FRAME + SLOT_CYCLES, 1);
    cycles(base + 4 * FRAME - now);
    if (err_collisions != errs_before + 1 || fifo_errs[0] != 1 || fifo_errs[1] != 1
        || discards[0] != FIFO_DEPTH - FIFO_WATERMARK
        || (third && (fifo_errs[2] != 1 || discards[2] != FIFO_DEPTH - FIFO_WATERMARK))) begin
      fail($sformatf(
           "error collision: %0d collisions, errors %0d, %0d, %0d, %0d discarded",
           err_collisions - errs_before,
           fifo_errs[0],
           fifo_errs[1],
           third ? fifo_errs[2] : 0,
           discards[0]
           ));
    end
  endtask

  // Restart of one channel in mid-traffic, with a beat for it in the same cycle
  task automatic test_restart();
    int victim;
    int pops_before[NUM_CHANNELS];
    test_long_run(6);
    victim = $urandom_range(NUM_CHANNELS - 1);
    clear_counts();
    @(negedge clk);
    while (!(s_tvalid && s_tdest == CH_W'(victim))) @(negedge clk);
    restart[victim] = 1'b1;
    @(negedge clk);
    restart[victim] = 1'b0;
    src_rebase(victim);
    src_bounded[victim] = 1'b0;
    cycles(2);
    @(negedge clk);
    if (drops[victim] != 1) fail($sformatf("restart: %0d drops, expected 1", drops[victim]));

    // restart again in the middle of the channel's own slot
    cycles(3 * FRAME);
    wait (model_running[victim] && slot_pop && cyc % BEAT_CYCLES == 1
          && ((cyc / BEAT_CYCLES) / SLOT_BEATS) % NUM_CHANNELS == victim
          && (cyc / BEAT_CYCLES) % SLOT_BEATS == 7);
    restart[victim] <= 1'b1;
    @(posedge clk);
    restart[victim] <= 1'b0;
    src_rebase(victim);
    cycles(6 * FRAME);

    // disable and enable again
    enable[victim] <= 1'b0;
    cycles($urandom_range(FRAME, 50));
    enable[victim] <= 1'b1;
    src_rebase(victim);
    foreach (pops_before[c]) pops_before[c] = pops[c];
    cycles(8 * FRAME);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (c != victim && (drops[c] != 0 || fifo_errs[c] != 0 || pops[c] - pops_before[c] != 8 * 16)) begin
        fail($sformatf("restart: bystander channel %0d disturbed", c));
      end
    end
    if (fifo_errs[victim] != 0) fail("restart: FIFO error on the restarted channel");
  endtask

  // Block reset in mid-traffic with a beat waiting when it ends
  task automatic test_block_reset();
    test_long_run(6);
    cycles($urandom_range(FRAME));
    block_reset($urandom_range(6, 1));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      src_rebase(c);
      src_bounded[c] = 1'b0;
    end
    cycles(4);
    @(negedge clk);
    if (first_tok_cycle != 2) fail("block reset: first token not 2 cycles after release");
    cycles(8 * FRAME);
    clear_counts();
    cycles(8 * FRAME);
    expect_clean("after block reset");
  endtask

  initial begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      src_mode[c] = SRC_OFF;
      src_bounded[c] = 1'b0;
      pushes[c] = 0;
      pops[c] = 0;
    end
    clear_counts();
    cycles(3);
    rst_n <= 1'b1;
    cycles(2);

    test_reset_start();
    $display("sched %0d channels: reset start done at cycle %0d", NUM_CHANNELS, now);
    test_enable_phases();
    $display("sched %0d channels: enable phases done at cycle %0d", NUM_CHANNELS, now);
    test_long_run(200);
    $display("sched %0d channels: long run done at cycle %0d", NUM_CHANNELS, now);
    test_beyond_bound();
    $display("sched %0d channels: beyond bound done at cycle %0d", NUM_CHANNELS, now);
    test_error_collision();
    $display("sched %0d channels: error collision done at cycle %0d", NUM_CHANNELS, now);
    test_restart();
    $display("sched %0d channels: restart done at cycle %0d", NUM_CHANNELS, now);
    test_block_reset();
    $display("sched %0d channels: block reset done at cycle %0d", NUM_CHANNELS, now);

    $display("sched %0d channels: %0d samples pushed, %0d popped, %0d errors", NUM_CHANNELS, total(
             pushes), total(pops), errors);
    $display("sched %0d channels: slot-start level within the bound from %0d to %0d", NUM_CHANNELS,
             start_level_min, start_level_max);
    if (errors != 0) $fatal(1, "sched %0d channels: FAILED", NUM_CHANNELS);
    $display("sched %0d channels: PASSED", NUM_CHANNELS);
    $finish;
  end

endmodule
