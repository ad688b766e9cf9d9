// Unit testbench of the equalizer against the C model, with channels in alternating slots.
module tb_eq
  import dh_pkg::*;
  import dh_eq_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
);

  localparam int FRAMES = 300;
  localparam int CMA_FRAME = 10;  // first frame in constant-modulus mode
  localparam int LMS_FRAME = 120;  // first frame in decision-directed mode
  localparam int FALLBACK_FRAME = 150;  // back to constant modulus, taps kept
  localparam int RETURN_FRAME = 165;  // decision-directed again
  localparam int RESTART0_FRAME = 180;
  localparam int RESTART1_FRAME = 230;  // with a change of mode
  localparam int RESET_FRAME = 60;  // block reset inside the slot of channel 1
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int MAX_ERRORS = 20;

  // MODEL
  import "DPI-C" function void eqm_reset(input int ch);
  import "DPI-C" function void eqm_slot(
    input int ch,
    input int order,
    input int dfe,
    input int eq_mode,
    input int cma_step,
    input int lms_step
  );
  import "DPI-C" function int eqm_sample(
    input  int ch,
    input  int re,
    input  int im,
    input  int strobe,
    output int s_re,
    output int s_im,
    output int d_re,
    output int d_im,
    output int perr
  );
  import "DPI-C" function int eqm_stat(input int which);
  import "DPI-C" function int eqm_tap(
    input int ch,
    input int k,
    input int part
  );
  import "DPI-C" function int eqm_line(
    input int ch,
    input int i,
    input int part
  );
  import "DPI-C" function int eqm_dec(
    input int ch,
    input int i,
    input int part
  );
  import "DPI-C" function int eqm_err(
    input int ch,
    input int i,
    input int part
  );
  import "DPI-C" function int eqm_count(input int ch);
  import "DPI-C" function int eqm_err_mode(
    input int ch,
    input int i
  );
  import "DPI-C" function int eqm_avg(input int ch);
  import "DPI-C" function int eqm_lock(
    input int ch,
    input int order,
    input int enter,
    input int exit_threshold
  );

  // DUT
  logic                           clk = 1'b0;
  logic                           rst_n;
  logic        [NUM_CHANNELS-1:0] restart;
  mode_t       [NUM_CHANNELS-1:0] mode;
  loopctl_t    [NUM_CHANNELS-1:0] loopctl;
  logic                           tok_valid;
  tok_t                           tok;
  logic                           dec_valid;
  dec_t                           dec;
  logic                           perr_valid;
  chan_t                          perr_chan;
  epoch_t                         perr_epoch;
  logic signed [            15:0] perr;
  tune_t       [NUM_CHANNELS-1:0] tune;
  logic                           lock_valid;
  lock_post_t                     lock;

  always #1 clk = ~clk;

  dh_eq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_restart   (restart),
      .i_mode      (mode),
      .i_loopctl   (loopctl),
      .i_tok_valid (tok_valid),
      .i_tok       (tok),
      .o_dec_valid (dec_valid),
      .o_dec       (dec),
      .o_perr_valid(perr_valid),
      .o_perr_chan (perr_chan),
      .o_perr_epoch(perr_epoch),
      .o_perr      (perr),
      .i_tune      (tune),
      .o_lock_valid(lock_valid),
      .o_lock      (lock)
  );

  // EXPECTED RESULTS
  typedef struct {
    int epoch;
    int s_re;
    int s_im;
    int d_re;
    int d_im;
    int perr;
  } expect_t;

  expect_t dec_queue             [NUM_CHANNELS] [$];
  int      perr_queue            [NUM_CHANNELS] [$];
  int      errors = 0;
  int      decisions = 0;
  int      ctx_checks = 0;
  int      cycle = 0;
  int      last_dec_cycle = 0;

  // CHANNEL SETTINGS
  qam_e    order                 [NUM_CHANNELS];
  logic    dfe                   [NUM_CHANNELS];
  int      epoch                 [NUM_CHANNELS];
  logic    next_on               [NUM_CHANNELS];
  logic    seen                  [NUM_CHANNELS];
  logic    reset_due             [NUM_CHANNELS];
  qam_e    order_after;
  logic    dfe_after;

  // SYMBOL SOURCE
  int      sym_prev_re           [NUM_CHANNELS];
  int      sym_prev_im           [NUM_CHANNELS];
  int      sym_cur_re            [NUM_CHANNELS];
  int      sym_cur_im            [NUM_CHANNELS];
  int      sym_next_re           [NUM_CHANNELS];
  int      sym_next_im           [NUM_CHANNELS];

  // COVERAGE COUNTS
  int      slots_7 = 0;
  int      slots_8 = 0;
  int      collisions = 0;
  int      block_resets = 0;
  int      saturated_inputs = 0;
  int      saturated_taps = 0;
  int      cfg;
  int      last_beat_symbols = 0;
  int      posts_good = 0;
  int      posts_bad = 0;
  int      posts_between = 0;
  int      skipped_updates = 0;
  int      feedback_clears = 0;
  int      overload_drops = 0;

  // Events counted by the model
  localparam int STAT_SKIPPED = 0;  // updates skipped after a mode switch
  localparam int STAT_FB_CLEARS = 1;  // feedback taps cleared in constant modulus
  localparam int STAT_OVERLOADS = 2;  // overloaded symbols dropped from the update

  // EXPECTED LOCK POSTS
  // Taken from the model when the drain window of the channel's slot closes.
  typedef struct {
    logic check;
    int   epoch;
    int   flags;
  } post_t;
  post_t post_expect[NUM_CHANNELS];

  function automatic eq_mode_e mode_of_frame(int frame);
    if (frame < CMA_FRAME) return EQ_HOLD;
    if (frame < LMS_FRAME) return EQ_CMA;
    if (frame >= FALLBACK_FRAME && frame < RETURN_FRAME) return EQ_CMA;
    return EQ_LMS;
  endfunction

  function automatic int limit_of(qam_e o);
    case (o)
      QAM16:   return 3;
      QAM32:   return 5;
      QAM64:   return 7;
      QAM128:  return 11;
      default: return 15;
    endcase
  endfunction

  task automatic draw_symbol(input int ch, output int re, output int im);
    int lim;
    int corner;
    lim = limit_of(order[ch]);
    corner = (order[ch] == QAM32) ? 3 : (order[ch] == QAM128) ? 7 : lim;
    do begin
      re = 2 * $urandom_range(lim) - lim;
      im = 2 * $urandom_range(lim) - lim;
    end while ((re > corner || re < -corner) && (im > corner || im < -corner));
  endtask

  function automatic int noise();
    return $urandom_range(64) - 32;
  endfunction

  // Samples at two per symbol through a short echo, 512 LSBs per level.
  task automatic make_sample(input int ch, input logic on_time, output cplx_t sample);
    int re;
    int im;
    // setting 4 drives every saturation with full-scale noise
    if (cfg == 4) begin
      sample.re = 16'($urandom);
      sample.im = 16'($urandom);
      return;
    end
    if (on_time) begin
      sym_prev_re[ch] = sym_cur_re[ch];
      sym_prev_im[ch] = sym_cur_im[ch];
      sym_cur_re[ch]  = sym_next_re[ch];
      sym_cur_im[ch]  = sym_next_im[ch];
      draw_symbol(ch, sym_next_re[ch], sym_next_im[ch]);
      re = 512 * sym_cur_re[ch] + 77 * sym_prev_re[ch] - 30 * sym_prev_im[ch] + noise();
      im = 512 * sym_cur_im[ch] + 77 * sym_prev_im[ch] + 30 * sym_prev_re[ch] + noise();
    end else begin
      re = 300 * (sym_cur_re[ch] + sym_next_re[ch]) - 40 * sym_prev_re[ch] + noise();
      im = 300 * (sym_cur_im[ch] + sym_next_im[ch]) - 40 * sym_prev_im[ch] + noise();
    end
    sample.re = 16'(re);
    sample.im = 16'(im);
  endtask

  // SLOT PLAN
  // Flipping beat 7 between sample and skip moves every later on-time sample by one beat.
  task automatic plan_slot(input int ch, input logic want_last_on, input logic want_end_on,
                           output logic [15:0] valid, output logic [15:0] strobe);
    logic on;
    int   skips;
    int   symbols;
    valid = '1;
    skips = $urandom_range(3);
    if (skips == 3) skips = 0;
    for (int s = 0; s < skips; s++) valid[$urandom_range(15)] = 1'b0;
    if (want_last_on) valid[15] = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      on = next_on[ch];
      for (int b = 0; b < 16; b++) begin
        strobe[b] = valid[b] && on;
        if (valid[b]) on = !on;
      end
      if ((want_last_on && !strobe[15]) || (want_end_on && !on)) valid[7] = !valid[7];
      else break;
    end
    next_on[ch] = on;
    symbols = $countones(strobe);
    if (symbols == 7) slots_7++;
    if (symbols == 8) slots_8++;
    if (strobe[15]) last_beat_symbols++;
  endtask

  // STIMULUS
  int          frame;
  int          slot_beats;
  logic [15:0] plan_valid;
  logic [15:0] plan_strobe;

  initial begin
    if (!$value$plusargs("cfg=%d", cfg)) cfg = 1;
    // channels past the first two cycle through the orders
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      order[c] = qam_e'(c % 5);
      dfe[c]   = c[0];
    end
    case (cfg)
      2: begin
        order[0] = QAM256;
        dfe[0] = 1'b1;
        order[1] = QAM32;
        dfe[1] = 1'b0;
        order_after = QAM128;
        dfe_after = 1'b1;
      end
      3: begin
        order[0] = QAM128;
        dfe[0] = 1'b0;
        order[1] = QAM16;
        dfe[1] = 1'b1;
        order_after = QAM256;
        dfe_after = 1'b0;
      end
      default: begin
        order[0] = QAM16;
        dfe[0] = 1'b0;
        order[1] = QAM64;
        dfe[1] = 1'b1;
        order_after = QAM32;
        dfe_after = 1'b0;
      end
    endcase

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      eqm_reset(c);
      epoch[c] = c;
      next_on[c] = 1'b1;
      seen[c] = 1'b0;
      reset_due[c] = 1'b0;
      sym_prev_re[c] = 0;
      sym_prev_im[c] = 0;
      sym_cur_re[c] = 0;
      sym_cur_im[c] = 0;
      draw_symbol(c, sym_next_re[c], sym_next_im[c]);
      mode[c] = '0;
      mode[c].order = order[c];
      mode[c].dfe = dfe[c];
      loopctl[c] = '0;
      loopctl[c].eq_mode = EQ_HOLD;
      tune[c] = '0;
      tune[c].eq_enter = EQ_ENTER_RESET;
      tune[c].eq_exit = EQ_EXIT_RESET;
      post_expect[c].check = 1'b0;
    end

    // programmed steps and thresholds on channel 0, built-in steps elsewhere
    case (cfg)
      2: begin
        tune[0].cma_step = 5'd19;
        tune[0].lms_step = 5'd17;
        tune[1].eq_enter = 16'd30000;
        tune[1].eq_exit  = 16'd50000;
      end
      3: begin
        tune[0].cma_step = 5'd16;
        tune[0].lms_step = 5'd14;
        tune[1].cma_step = 5'd15;
      end
      // Errors of overloaded symbols are dropped, so only a large step
      // drives the taps into saturation.
      4: begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          tune[c].cma_step = 5'd2;
          tune[c].lms_step = 5'd2;
        end
      end
      default: ;
    endcase

    rst_n = 1'b0;
    restart = '0;
    tok_valid = 1'b0;
    tok = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (frame = 0; frame < FRAMES; frame++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        logic  collide_here;
        logic  collide_next;
        cplx_t sample;
        int s_re, s_im, d_re, d_im, p;

        // The second-last channel ends its slot on an on-time sample and the last channel starts with one.
        collide_here = (frame % 3 == 1);
        collide_next = ((frame + 1) % 3 == 1);
        plan_slot(ch, (ch == NUM_CHANNELS - 2) && collide_here,
                  (ch == NUM_CHANNELS - 1) && collide_next, plan_valid, plan_strobe);
        if (ch == NUM_CHANNELS - 1 && collide_here && plan_valid[0] && plan_strobe[0]) collisions++;

        for (int beat = 0; beat < SLOT_BEATS; beat++) begin
          tok_t t;
          if (frame == RESET_FRAME && ch == 1 && beat == 5) begin
            block_reset();
            break;
          end
          // settings of the slot, as the stage samples them at its swap
          if (beat == 0)
            eqm_slot(ch, int'(order[ch]), int'(dfe[ch]), int'(mode_of_frame(frame)),
                     int'(tune[ch].cma_step), int'(tune[ch].lms_step));
          t = '0;
          t.hdr.chan = chan_t'(ch);
          t.hdr.epoch = epoch_t'(epoch[ch]);
          t.hdr.beat = BEAT_W'(beat);
          t.hdr.first = (beat == 0);
          t.hdr.last = (beat == SLOT_BEATS - 1);
          t.data_valid = plan_valid[beat];
          t.strobe = plan_strobe[beat];
          if (plan_valid[beat]) begin
            make_sample(ch, plan_strobe[beat], sample);
            t.data = sample;
            if (eqm_sample(
                    ch,
                    int'(sample.re),
                    int'(sample.im),
                    int'(plan_strobe[beat]),
                    s_re,
                    s_im,
                    d_re,
                    d_im,
                    p
                ) != 0) begin
              dec_queue[ch].push_back('{epoch[ch], s_re, s_im, d_re, d_im, p});
              perr_queue[ch].push_back(p);
            end
          end else begin
            t.data = '{re: 16'($urandom), im: 16'($urandom)};
          end

          tok_valid <= 1'b1;
          tok <= t;

          // A change of the loop controls inside the channel's own slot must
          // wait for its next slot, so scramble them here.
          if (beat == 3) loopctl[ch].eq_mode <= eq_mode_e'($urandom_range(3));

          // loop controls of the next channel, well ahead of its slot
          if (beat == 8) begin
            int next_ch;
            int next_frame;
            next_ch = (ch + 1) % NUM_CHANNELS;
            next_frame = (next_ch == 0) ? frame + 1 : frame;
            loopctl[next_ch].eq_mode <= mode_of_frame(next_frame);
          end

          // restarts in the channel's own slot
          if (beat == 8 && ch == 0 && frame == RESTART0_FRAME) begin
            restart[0] <= 1'b1;
            reset_due[0] = 1'b1;
          end
          if (beat == 8 && ch == 1 && frame == RESTART1_FRAME) begin
            restart[1] <= 1'b1;
            reset_due[1] = 1'b1;
          end

          @(posedge clk);
          tok_valid <= 1'b0;
          restart   <= '0;
          repeat (BEAT_CYCLES - 1) @(posedge clk);
        end
        if (frame == RESET_FRAME && ch == 1) break;
        seen[ch] = 1'b1;
      end
    end

    // empty slots keep the swaps going while the last results drain
    for (int slot = 0; slot < 2 * NUM_CHANNELS; slot++) begin
      for (int beat = 0; beat < SLOT_BEATS; beat++) begin
        tok_t t;
        t = '0;
        t.hdr.chan = chan_t'(slot % NUM_CHANNELS);
        t.hdr.epoch = epoch_t'(epoch[slot%NUM_CHANNELS]);
        t.hdr.beat = BEAT_W'(beat);
        t.hdr.first = (beat == 0);
        t.hdr.last = (beat == SLOT_BEATS - 1);
        tok_valid <= 1'b1;
        tok <= t;
        @(posedge clk);
        tok_valid <= 1'b0;
        repeat (BEAT_CYCLES - 1) @(posedge clk);
      end
    end
    finish_test();
  end

  // DECISION AND PHASE-ERROR CHECKS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && dec_valid) begin
      int ch;
      expect_t e;
      ch = int'(dec.chan);
      decisions++;
      last_dec_cycle <= cycle;
      if (ch >= NUM_CHANNELS || dec_queue[ch].size() == 0) begin
        report_error($sformatf("unexpected decision on channel %0d", ch));
      end else begin
        e = dec_queue[ch].pop_front();
        if (dec.slicer_in.re == 16'sh7fff || dec.slicer_in.re == 16'sh8000) saturated_inputs++;
        if (int'(dec.epoch) != (e.epoch % 16) || int'(dec.slicer_in.re) != e.s_re
            || int'(dec.slicer_in.im) != e.s_im || int'(dec.re) != e.d_re
            || int'(dec.im) != e.d_im) begin
          report_error($sformatf(
                       "ch %0d decision: got epoch %0d in (%0d,%0d) level (%0d,%0d), expected epoch %0d in (%0d,%0d) level (%0d,%0d)",
                       ch,
                       dec.epoch,
                       dec.slicer_in.re,
                       dec.slicer_in.im,
                       dec.re,
                       dec.im,
                       e.epoch % 16,
                       e.s_re,
                       e.s_im,
                       e.d_re,
                       e.d_im
                       ));
        end
      end
    end
    if (rst_n && perr_valid) begin
      int ch;
      int p;
      ch = int'(perr_chan);
      if (ch >= NUM_CHANNELS || perr_queue[ch].size() == 0) begin
        report_error($sformatf("unexpected phase error on channel %0d", ch));
      end else begin
        p = perr_queue[ch].pop_front();
        if (int'(perr) != p)
          report_error($sformatf("ch %0d phase error %0d, expected %0d", ch, perr, p));
      end
    end
  end

  // CONTEXT CHECK AT THE END OF EACH DRAIN WINDOW
  // Every result of the slot, including the trailing ones, must have landed in
  // the retired set of its own channel by now.
  logic retired_open_d;

  always @(posedge clk) begin
    retired_open_d <= dut.u_ctx.o_retired_open;
    if (rst_n && retired_open_d && !dut.u_ctx.o_retired_open) begin
      int ch;
      ch = int'(dut.u_ctx.o_retired_chan);
      if (ch < NUM_CHANNELS && seen[ch]) begin
        check_context(ch, eq_ctx_t'(dut.u_ctx.o_retired));
        post_expect[ch].check = 1'b1;
        post_expect[ch].epoch = epoch[ch];
        post_expect[ch].flags =
            eqm_lock(ch, int'(order[ch]), int'(tune[ch].eq_enter), int'(tune[ch].eq_exit));
        if (reset_due[ch]) begin
          eqm_reset(ch);
          reset_due[ch] = 1'b0;
          epoch[ch]++;
          if (ch == 1) begin
            order[1] = order_after;
            dfe[1]   = dfe_after;
            mode[1].order <= order_after;
            mode[1].dfe   <= dfe_after;
          end
        end
      end
    end
  end

  // LOCK POSTS
  always @(posedge clk) begin
    if (rst_n && lock_valid) begin
      int ch;
      int flags;
      ch = int'(lock.chan);
      flags = {30'd0, lock.bad, lock.good};
      if (flags == 1) posts_good++;
      if (flags == 2) posts_bad++;
      if (flags == 0) posts_between++;
      if (ch < NUM_CHANNELS && post_expect[ch].check) begin
        post_expect[ch].check = 1'b0;
        if (int'(lock.epoch) != post_expect[ch].epoch % 16 || flags != post_expect[ch].flags)
          report_error($sformatf(
                       "ch %0d lock post: epoch %0d good %0d bad %0d, expected epoch %0d flags %0d",
                       ch,
                       lock.epoch,
                       lock.good,
                       lock.bad,
                       post_expect[ch].epoch % 16,
                       post_expect[ch].flags
                       ));
      end
    end
  end

  task automatic check_context(input int ch, input eq_ctx_t ctx);
    int bad;
    bad = 0;
    ctx_checks++;
    if (int'(ctx.count) != eqm_count(ch)) bad++;
    if (int'(ctx.avg) != eqm_avg(ch)) bad++;
    for (int i = 0; i < LMS_DELAY; i++) begin
      if (int'(ctx.err_mode[i]) != eqm_err_mode(ch, i)) bad++;
    end
    for (int i = 0; i < LMS_DELAY; i++) begin
      if (int'(ctx.err[i].re) != eqm_err(ch, i, 0) || int'(ctx.err[i].im) != eqm_err(ch, i, 1))
        bad++;
    end
    for (int i = 0; i < DEC_RING; i++) begin
      if (int'(ctx.dec[i].re) != eqm_dec(ch, i, 0) || int'(ctx.dec[i].im) != eqm_dec(ch, i, 1))
        bad++;
    end
    for (int k = 0; k < NUM_TAPS; k++) begin
      if (ctx.taps[k].re == TAP_W'((1 << (TAP_W - 1)) - 1) || ctx.taps[k].re == TAP_W'(1 << (TAP_W - 1)))
        saturated_taps++;
      if (int'(ctx.taps[k].re) != eqm_tap(
              ch, k, 0
          ) || int'(ctx.taps[k].im) != eqm_tap(
              ch, k, 1
          )) begin
        if (bad < 3)
          $display(
              "  tap %0d: (%0d,%0d) expected (%0d,%0d)",
              k,
              ctx.taps[k].re,
              ctx.taps[k].im,
              eqm_tap(
                  ch, k, 0
              ),
              eqm_tap(
                  ch, k, 1
              )
          );
        bad++;
      end
    end
    for (int i = 0; i < LINE_LEN; i++) begin
      if (int'(ctx.line[i].re) != eqm_line(ch, i, 0) || int'(ctx.line[i].im) != eqm_line(ch, i, 1))
        bad++;
    end
    if (bad != 0)
      report_error($sformatf("ch %0d context after its slot: %0d fields differ", ch, bad));
  endtask

  // Results still in flight are lost, and the scheduler starts again with
  // the first beat of channel 0 in the first cycle out of reset.
  task automatic block_reset();
    rst_n <= 1'b0;
    tok_valid <= 1'b0;
    repeat (2) @(posedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      dec_queue[c].delete();
      perr_queue[c].delete();
      eqm_reset(c);
      seen[c] = 1'b0;
      reset_due[c] = 1'b0;
    end
    loopctl[0].eq_mode <= mode_of_frame(frame + 1);
    block_resets++;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic report_error(input string text);
    errors++;
    if (errors <= MAX_ERRORS) $error("%0d: %s", cycle, text);
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (rst_n && cycle > last_dec_cycle + WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no decision for %0d cycles", WATCHDOG_CYCLES);
    end
  end

  task automatic finish_test();
    skipped_updates = eqm_stat(STAT_SKIPPED);
    feedback_clears = eqm_stat(STAT_FB_CLEARS);
    overload_drops  = eqm_stat(STAT_OVERLOADS);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (dec_queue[c].size() != 0)
        report_error($sformatf("ch %0d: %0d decisions never came", c, dec_queue[c].size()));
      if (perr_queue[c].size() != 0)
        report_error($sformatf("ch %0d: %0d phase errors never came", c, perr_queue[c].size()));
    end
    if (slots_7 == 0 || slots_8 == 0 || collisions == 0 || last_beat_symbols == 0 || block_resets == 0)
      report_error($sformatf(
                   "stimulus missed a case: 7-symbol slots %0d, 8-symbol slots %0d, collisions %0d",
                   slots_7,
                   slots_8,
                   collisions
                   ));
    $display(
        "cfg %0d, %0d channels: %0d decisions, %0d context checks, slots with 7 symbols %0d, with 8 %0d, collisions %0d",
        cfg, NUM_CHANNELS, decisions, ctx_checks, slots_7, slots_8, collisions);
    $display("saturated slicer inputs %0d, saturated taps in context checks %0d", saturated_inputs,
             saturated_taps);
    $display("lock posts: good %0d, bad %0d, between %0d", posts_good, posts_bad, posts_between);
    $display("updates skipped after a mode switch %0d, feedback clears %0d, overloads %0d",
             skipped_updates, feedback_clears, overload_drops);
    if (cfg == 4 && overload_drops == 0) report_error("no overloaded symbol");
    if (skipped_updates == 0 || feedback_clears == 0)
      report_error($sformatf(
                   "mode switch not exercised: %0d skipped updates, %0d feedback clears",
                   skipped_updates,
                   feedback_clears
                   ));
    if (cfg != 4 && (posts_good == 0 || posts_bad == 0 || posts_between == 0))
      report_error($sformatf(
                   "lock posts missed an outcome: good %0d, bad %0d, between %0d",
                   posts_good,
                   posts_bad,
                   posts_between
                   ));
    if (cfg == 4 && (saturated_inputs == 0 || saturated_taps == 0))
      report_error(
          $sformatf(
          "saturation not reached: %0d slicer inputs, %0d taps", saturated_inputs, saturated_taps));
    if (errors != 0) $fatal(1, "FAILED with %0d errors", errors);
    $display("PASSED");
    $finish;
  endtask

endmodule
