/* LEVEL STEPS AT THE CROSS ORDERS */
/* Eight channels of 32- and 128-QAM, +1,000 ppm and 2% carrier offset,
   left to the sequencer from their start:

   - channels 0 to 3 at 6.92 MBaud (D = 1): 32-QAM linear, 32-QAM decision
     feedback, 128-QAM linear, 128-QAM decision feedback,
   - channels 4 and 5 at 1.74 MBaud (D = 2), 32- and 128-QAM, one linear
     and one decision feedback, swapped from run to run,
   - channel 6 at 6.92 MBaud takes one 20 dB step while it is still in
     constant modulus (LOCK.EQ_DD clear, state FREQ or PHASE), and must
     then reach LOCK.TS without a restart or a lock fall,
   - channel 7 at 6.92 MBaud gets a live write of the AGC setpoint, 1.5 dB
     below or above the built-in one, once it holds LOCK.TS.

   The order of channels 6 and 7, the mode of channels 4 to 7 and the
   direction of every first step change from run to run. The first two
   runs are noiseless. In the other two the 32-QAM channels carry a fixed
   noise floor, so that a corner decision can also come from noise. Once a channel
   holds LOCK.TS and a quiet stretch has shown no lock event, it steps by
   20 dB and back, ODD_STEPS times at 6.92 MBaud and ODD_SLOW_STEPS times
   at 1.74 MBaud, ODD_STEP_SYMBOLS of its own symbols apart. After each step
   and after the setpoint write no lock event may be raised, LOCK.TS must
   hold, and at most ODD_FLAGGED_MAX packets may be uncorrectable.

   On 32-QAM a slicer input in a missing corner (both axes beyond 4 levels)
   is clamped to a point with one axis at +-3, which the slicer gain's
   restore reads as an inner level. The run counts such inputs among the
   held decisions, among the last ODD_RESTORE_SYMBOLS held decisions of
   each hold, where the restore runs, and in the ODD_AFTER_SYMBOLS unheld
   decisions after the hold, and prints the MER and the symbol errors of
   those decisions beside the channel's MER before the steps. */
#define ODD_STEP_SYMBOLS 12000
#define ODD_STEPS 4
#define ODD_SLOW_STEPS 2
#define ODD_QUIET 3000
#define ODD_FLAGGED_MAX 4
#define ODD_LOCK_SYMBOLS 60000
#define ODD_EARLY_SYMBOLS 3000 /* in FREQ, the step before EQ_DD waits for this much constant modulus */
#define ODD_SETPOINT_DB 1.5
#define ODD_RESTORE_SYMBOLS 24
#define ODD_AFTER_SYMBOLS 1000
#define ODD_NOISE_LOW_DB 22 /* Es/N0 of 32-QAM at -32 dBFS in the third and fourth run */

enum { ODD_STEP_EARLY = 6, ODD_SETPOINT = 7 };

/* SLICER WATCH */
typedef struct {
  int corner_level; /* slicer input LSBs beyond which both axes put a symbol in a missing corner */
  int in_hold;
  long held, held_corners;
  int recent[ODD_RESTORE_SYMBOLS]; /* corner flags of the last held decisions */
  long recent_count;
  long restore_corners; /* in the last ODD_RESTORE_SYMBOLS held decisions of the holds so far */
  long after, after_corners, after_errors_start, after_errors;
  double after_signal, after_error;
} odd_watch_t;

static odd_watch_t odd_watch[PLAN_COUNT];
static int odd_run; /* 0 to 3 */

static void odd_watch_start(int chan, int order) {
  odd_watch_t *w = &odd_watch[chan];
  memset(w, 0, sizeof *w);
  w->corner_level = order == DH_QAM32 ? 4 * 512 : order == DH_QAM128 ? 8 * 512 : 0x7FFFFFFF;
}

static void odd_watch_decision(int chan, int in_re, int in_im, int re, int im, int hold) {
  odd_watch_t *w = &odd_watch[chan];
  path_meter_t *m = &path_meter[chan];
  int corner = abs(in_re) >= w->corner_level && abs(in_im) >= w->corner_level;
  if (hold) {
    w->in_hold = 1;
    w->held++;
    w->held_corners += corner;
    w->recent[w->recent_count++ % ODD_RESTORE_SYMBOLS] = corner;
    return;
  }
  if (w->in_hold) {
    /* first unheld decision after a hold */
    long n = w->recent_count < ODD_RESTORE_SYMBOLS ? w->recent_count : ODD_RESTORE_SYMBOLS;
    for (long k = 0; k < n; k++) w->restore_corners += w->recent[k];
    w->in_hold = 0;
    w->recent_count = 0;
    w->after = w->after_corners = 0;
    w->after_signal = w->after_error = 0;
    w->after_errors_start = m->errors;
  }
  if (w->after >= ODD_AFTER_SYMBOLS) return;
  double dr = 512.0 * re, di = 512.0 * im, er = in_re - dr, ei = in_im - di;
  w->after++;
  w->after_corners += corner;
  w->after_signal += dr * dr + di * di;
  w->after_error += er * er + ei * ei;
  w->after_errors = m->errors - w->after_errors_start;
}

static void odd_watch_clear(int chan) {
  odd_watch_t *w = &odd_watch[chan];
  w->held = w->held_corners = w->restore_corners = 0;
  w->recent_count = 0;
  w->in_hold = 0;
  w->after = w->after_corners = w->after_errors = 0;
  w->after_signal = w->after_error = 0;
  w->after_errors_start = path_meter[chan].errors;
}

static double odd_after_mer(int chan) {
  odd_watch_t *w = &odd_watch[chan];
  return w->after_error > 0 ? 10 * log10(w->after_signal / w->after_error) : 99.0;
}

/* CHANNEL TABLE */
typedef struct {
  plan_t plan;
  int dfe;
  int start_dbfs;
} odd_case_t;

static const char *odd_order_name(int order) { return order == DH_QAM32 ? "32" : order == DH_QAM128 ? "128" : "?"; }

static void odd_cases(int run, odd_case_t cases[PLAN_COUNT]) {
  for (int c = 0; c < PLAN_COUNT; c++) {
    plan_t fast = {DH_QAM32, 1, 6.92e6, 0, 1000, 0.02, 6, 0, 0, 0};
    cases[c].plan = fast;
    cases[c].dfe = c & 1;
    cases[c].start_dbfs = (c + run) % 2 ? -12 : -32;
  }
  cases[2].plan.order = cases[3].plan.order = DH_QAM128;
  for (int c = 4; c < 6; c++) {
    cases[c].plan.decim = 2;
    cases[c].plan.baud = 1.74e6;
    cases[c].plan.order = c == 4 ? DH_QAM32 : DH_QAM128;
    cases[c].dfe = (c + run) & 1;
  }
  cases[ODD_STEP_EARLY].plan.order = run & 1 ? DH_QAM32 : DH_QAM128;
  cases[ODD_STEP_EARLY].dfe = (run >> 1) & 1;
  cases[ODD_STEP_EARLY].start_dbfs = run & 1 ? -32 : -12;
  cases[ODD_SETPOINT].plan.order = run & 1 ? DH_QAM128 : DH_QAM32;
  cases[ODD_SETPOINT].dfe = !((run >> 1) & 1);

  /* The noise stays put through a step, so Es/N0 is ODD_NOISE_LOW_DB at
     -32 dBFS and 20 dB more at -12 dBFS. */
  for (int c = 0; run >= 2 && c < PLAN_COUNT; c++)
    if (cases[c].plan.order == DH_QAM32) cases[c].plan.es_n0_db = ODD_NOISE_LOW_DB + (cases[c].start_dbfs + 32);
}

/* ACQUISITION WITH THE EARLY STEP */
typedef struct {
  int level;    /* dBFS at the transmitter now */
  int steps;    /* steps to make once locked */
  int done;     /* steps and the setpoint write judged */
  int open;     /* a window is running */
  long end;     /* cycle at which it closes */
  unsigned before; /* uncorrectable packets at its start */
  int up;
  int setpoint; /* the window is the setpoint write's */
} odd_chan_t;

static odd_chan_t odd_chan[PLAN_COUNT];

/* Polls every channel until each holds LOCK.TS or has run ODD_LOCK_SYMBOLS
   of its own symbols. The channel given as early takes its step at the
   first poll that finds it in FREQ with ODD_EARLY_SYMBOLS or more behind it,
   or in PHASE, and LOCK.EQ_DD clear. Returns the mask of locked channels. */
static int odd_acquire(int early, int *early_done, unsigned *early_lock) {
  int locked = 0, given_up = 0;
  unsigned last[PLAN_COUNT];
  for (int c = 0; c < PLAN_COUNT; c++) last[c] = ~0u;
  *early_done = 0;
  while ((locked | given_up) != 0xFF) {
    wait_cycles(PATH_POLL);
    for (int c = 0; c < PLAN_COUNT; c++) {
      if (((locked | given_up) >> c) & 1) continue;
      unsigned lock = reg_read(DH_CH_LOCK(c));
      double symbols = path_symbols(c, tb_cycle() - path_enabled[c]);
      if (lock != last[c])
        printf("channel %d: LOCK 0x%03x at %.0f symbols, MER %.1f dB and carrier left at the slicer %+.4f of the "
               "symbol rate over %ld decisions since the last change\n",
               c, lock, symbols, path_meter_mer(c), path_meter_turn(c), path_meter[c].measured);
      if (lock != last[c]) path_meter_start(c);
      last[c] = lock;
      unsigned state = DH_FIELD_GET(lock, DH_LOCK_SEQ_STATE);
      if (c == early && !*early_done && !(lock & DH_LOCK_EQ_DD_MASK) &&
          (state == 3 || (state == 2 && symbols >= ODD_EARLY_SYMBOLS))) {
        path_clear_status(c);
        *early_lock = lock;
        int db = odd_chan[c].level == -12 ? -20 : 20;
        dh_tx_step_now(c, db);
        odd_chan[c].level += db;
        *early_done = 1;
        printf("channel %d: 20 dB step %s before EQ_DD at %.0f symbols, LOCK 0x%03x (state %u)\n", c,
               db > 0 ? "up" : "down", symbols, lock, state);
      }
      if (lock & DH_LOCK_TS_MASK) {
        locked |= 1 << c;
        path_locked[c] = tb_cycle();
        path_meter_start(c);
        printf("channel %d: LOCK.TS after %.0f symbols\n", c, symbols);
      } else if (symbols >= ODD_LOCK_SYMBOLS) {
        given_up |= 1 << c;
        printf("channel %d: no LOCK.TS after %.0f symbols, LOCK 0x%03x (state %u), MER %.1f dB over %ld decisions\n",
               c, symbols, lock, state, path_meter_mer(c), path_meter[c].measured);
      }
    }
  }
  return locked;
}

/* STEP WINDOWS */
static void odd_open(int chan, const odd_case_t *e) {
  odd_chan_t *s = &odd_chan[chan];
  path_clear_status(chan);
  s->before = path_uncorrectable(chan);
  path_meter_start(chan);
  odd_watch_clear(chan);
  s->open = 1;
  s->end = tb_cycle() + path_cycles_for(&e->plan, ODD_STEP_SYMBOLS * (1 + 1500e-6));
  s->setpoint = chan == ODD_SETPOINT && s->done == 0;
  if (s->setpoint) {
    unsigned builtin = agc_setpoint(e->plan.order), sign = odd_run & 1;
    unsigned setpoint = (unsigned)lround(builtin * pow(10, (sign ? ODD_SETPOINT_DB : -ODD_SETPOINT_DB) / 10));
    reg_write(DH_CH_AGC(chan), DH_FIELD_PREP(DH_AGC_SETPOINT, setpoint) |
                                   DH_FIELD_PREP(DH_AGC_SHIFT, DH_FIELD_GET(DH_CH_AGC_RESET, DH_AGC_SHIFT)));
    printf("channel %d: AGC setpoint %u written over the built-in %u (%+.1f dB)\n", chan, setpoint, builtin,
           sign ? ODD_SETPOINT_DB : -ODD_SETPOINT_DB);
    return;
  }
  s->up = s->level == -32;
  dh_tx_step_now(chan, s->up ? 20 : -20);
  s->level += s->up ? 20 : -20;
}

static void odd_close(int chan, const odd_case_t *e, long worst_flagged[2], long worst_after[2], int steps[2]) {
  odd_chan_t *s = &odd_chan[chan];
  path_meter_t *m = &path_meter[chan];
  odd_watch_t *w = &odd_watch[chan];
  unsigned flagged = path_uncorrectable(chan) - s->before;
  const char *what = s->setpoint ? "setpoint write" : s->up ? "20 dB step up" : "20 dB step down";
  printf("channel %d (%s-QAM, %.2f MBaud, %s): %s, %ld symbol errors in %ld matched symbols after it (%ld not "
         "matched), %ld decisions held with %ld errors among them, MER %.2f dB over %ld unheld, %u uncorrectable "
         "packets\n",
         chan, odd_order_name(e->plan.order), e->plan.baud / 1e6, e->dfe ? "decision feedback" : "linear", what,
         m->errors, m->symbols, m->unmatched, m->held, m->held_errors, path_meter_mer(chan), m->measured, flagged);
  printf("channel %d: decisions after the %s numbered from 0, errors from %ld to %ld, last held %ld\n", chan, what,
         m->first_error, m->last_error, m->last_held);
  printf("channel %d: corner slicer inputs %ld of %ld held, %ld in the restore symbols; first %ld unheld after the "
         "hold: MER %.2f dB, %ld symbol errors, %ld corner inputs\n",
         chan, w->held_corners, w->held, w->restore_corners, w->after, odd_after_mer(chan), w->after_errors,
         w->after_corners);
  SW_CHECK(flagged <= ODD_FLAGGED_MAX, "channel %d: %u uncorrectable packets after the %s, more than %d", chan, flagged,
           what, ODD_FLAGGED_MAX);
  path_check_events(chan, s->setpoint ? "after the setpoint write" : s->up ? "after a step up" : "after a step down");
  int big = e->plan.order == DH_QAM128;
  steps[big]++;
  if ((long)flagged > worst_flagged[big]) worst_flagged[big] = flagged;
  if (w->after_errors > worst_after[big]) worst_after[big] = w->after_errors;
  s->open = 0;
  s->done++;
}

static void test_agc_step_odd(long cycles, int run) {
  odd_case_t cases[PLAN_COUNT];
  dh_tx_cfg_t cfg;
  uint64_t seed = 3800 + 50 * (uint64_t)run;
  (void)cycles;
  odd_run = run;
  path_decision_watch = odd_watch_decision;
  odd_cases(run, cases);
  tb_sink_config(PATH_SINK_READY, 0);
  for (int c = 0; c < PLAN_COUNT; c++) {
    path_tx_config(&cases[c].plan, seed + (uint64_t)c, &cfg);
    path_draw_phases(&cfg);
    cfg.level_dbfs = cases[c].start_dbfs;
    memset(&odd_chan[c], 0, sizeof odd_chan[c]);
    odd_chan[c].level = cases[c].start_dbfs;
    odd_chan[c].steps = (cases[c].plan.decim == 1 ? ODD_STEPS : ODD_SLOW_STEPS) + (c == ODD_SETPOINT);
    odd_watch_start(c, cases[c].plan.order);
    path_seq_start(c, &cases[c].plan, &cfg, cases[c].dfe);
    printf("channel %d: %s-QAM at %.2f MBaud, %s, from %d dBFS", c, odd_order_name(cases[c].plan.order),
           cases[c].plan.baud / 1e6, cases[c].dfe ? "decision feedback" : "linear", cases[c].start_dbfs);
    if (cases[c].plan.es_n0_db > 0) printf(", Es/N0 %.0f dB there", cases[c].plan.es_n0_db);
    printf("\n");
  }

  /* acquisition, with the step in constant modulus */
  int early_done;
  unsigned early_lock = 0;
  int locked = odd_acquire(ODD_STEP_EARLY, &early_done, &early_lock);
  SW_CHECK(early_done, "channel %d: reached LOCK.EQ_DD or its limit before the step in constant modulus",
           ODD_STEP_EARLY);
  if (early_done) {
    unsigned status = reg_read(DH_CH_STATUS(ODD_STEP_EARLY)), lock = reg_read(DH_CH_LOCK(ODD_STEP_EARLY));
    unsigned falls = status & (PATH_LOCK_EVENTS & ~DH_STATUS_DEINT_LOST_MASK);
    printf("channel %d after the step in constant modulus: STATUS 0x%08x, LOCK 0x%03x\n", ODD_STEP_EARLY, status,
           lock);
    SW_CHECK(!falls, "channel %d: lock fall, restart or LOS after the step in constant modulus, STATUS 0x%08x",
             ODD_STEP_EARLY, falls);
    SW_CHECK((locked >> ODD_STEP_EARLY) & 1, "channel %d: no LOCK.TS within %d symbols after the step in constant "
             "modulus", ODD_STEP_EARLY, ODD_LOCK_SYMBOLS);
  }
  SW_CHECK(locked == 0xFF, "not every channel reached LOCK.TS within %d symbols", ODD_LOCK_SYMBOLS);
  if (!locked) return;

  /* quiet stretch, then the MER before the steps */
  for (int c = 0; c < PLAN_COUNT; c++) {
    path_clear_status(c);
    path_meter_start(c);
  }
  wait_cycles((int)path_cycles_for(&cases[4].plan, ODD_QUIET));
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((locked >> c) & 1) {
      path_report_meter(c, "before the steps");
      path_check_events(c, "before the steps");
    }

  /* every channel on its own clock of windows */
  long worst_flagged[2] = {0, 0}, worst_after[2] = {0, 0};
  int steps[2] = {0, 0};
  for (;;) {
    int busy = 0;
    for (int c = 0; c < PLAN_COUNT; c++) {
      odd_chan_t *s = &odd_chan[c];
      if (!((locked >> c) & 1)) continue;
      if (s->open && tb_cycle() >= s->end) odd_close(c, &cases[c], worst_flagged, worst_after, steps);
      if (!s->open && s->done < s->steps) odd_open(c, &cases[c]);
      busy |= s->open;
    }
    if (!busy) break;
    wait_cycles(PATH_POLL);
  }
  printf("32-QAM: %d windows, worst %ld uncorrectable packets, worst %ld symbol errors in the %d decisions after a "
         "hold; 128-QAM: %d, %ld and %ld\n",
         steps[0], worst_flagged[0], worst_after[0], ODD_AFTER_SYMBOLS, steps[1], worst_flagged[1], worst_after[1]);
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((locked >> c) & 1) path_seq_counters(c);
}

/* TWO STEPS DOWN */
/* Eight channels at 6.92 MBaud, 16-QAM on channels 0 to 3 and 32-QAM on 4
   to 7, linear and decision feedback mixed, from -12 dBFS. Once all hold
   LOCK.TS, every channel steps 20 dB down at once, and each steps 20 dB
   down again DOUBLE_SPACING_MS[c % 4] later, to -52 dBFS, where the AGC
   gain is still inside its range at both orders. From the first step to
   DOUBLE_AFTER_SYMBOLS after the second, no lock event may be raised (a
   loss of signal or a restart among them), LOCK.TS must hold, and at most
   ODD_FLAGGED_MAX packets a step may be uncorrectable. The held gain of the
   loss-of-signal rule follows the posted gain by 2^-6 of a factor of two
   every 64 frames (1.47 dB per ms), so the second step lifts the gain about
   40 - 1.47 t dB above it, t the spacing in ms, against the 25.96 dB of
   LOS_MARGIN at reset. */
#define DOUBLE_AFTER_SYMBOLS 12000
#define DOUBLE_CYCLES_PER_MS 384000

static const double double_spacing_ms[4] = {2, 6, 9, 12};

static double odd_gain_db(int chan) {
  int gain = (int16_t)(reg_read(DH_CH_AGC_GAIN(chan)) & DH_AGC_GAIN_MASK);
  return 6.0206 * gain / 4096;
}

static void test_agc_double(long cycles) {
  plan_t plans[2] = {{DH_QAM16, 1, 6.92e6, 0, 1000, 0.02, 6, 0, 0, 0}, {DH_QAM32, 1, 6.92e6, 0, 1000, 0.02, 6, 0, 0, 0}};
  dh_tx_cfg_t cfg;
  (void)cycles;
  tb_sink_config(PATH_SINK_READY, 0);
  for (int c = 0; c < PLAN_COUNT; c++) {
    path_tx_config(&plans[c >> 2], 3900 + (uint64_t)c, &cfg);
    path_draw_phases(&cfg);
    cfg.level_dbfs = -12;
    path_seq_start(c, &plans[c >> 2], &cfg, (c & 1) ^ (c >> 2));
  }
  int locked = path_wait_lock(0xFF, path_cycles_for(&plans[0], ODD_LOCK_SYMBOLS));
  SW_CHECK(locked == 0xFF, "not every channel reached LOCK.TS within %d symbols", ODD_LOCK_SYMBOLS);
  if (!locked) return;
  for (int c = 0; c < PLAN_COUNT; c++) path_clear_status(c);
  wait_cycles((int)path_cycles_for(&plans[0], ODD_QUIET));
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((locked >> c) & 1) path_check_events(c, "before the steps");

  /* A lost packet after a false loss of signal is the failure this run looks
     for, so the scoreboard lets it pass and the checks below name it. */
  unsigned before[PLAN_COUNT], between[PLAN_COUNT];
  double gain_before[PLAN_COUNT], gain_second[PLAN_COUNT];
  long second_at[PLAN_COUNT], end_at[PLAN_COUNT];
  int second_done = 0, ended = 0;
  int start = tb_cycle();
  for (int c = 0; c < PLAN_COUNT; c++) {
    if (!((locked >> c) & 1)) continue;
    tb_allow_loss(c);
    path_clear_status(c);
    before[c] = path_uncorrectable(c);
    gain_before[c] = odd_gain_db(c);
    path_meter_start(c);
    dh_tx_step_now(c, -20);
    second_at[c] = start + (long)(double_spacing_ms[c & 3] * DOUBLE_CYCLES_PER_MS);
    end_at[c] = second_at[c] + path_cycles_for(&plans[c >> 2], DOUBLE_AFTER_SYMBOLS * (1 + 1500e-6));
  }

  unsigned last[PLAN_COUNT];
  for (int c = 0; c < PLAN_COUNT; c++) last[c] = ~0u;
  while (ended != locked) {
    wait_cycles(PATH_POLL);
    for (int c = 0; c < PLAN_COUNT; c++) {
      if (!((locked >> c) & 1) || ((ended >> c) & 1)) continue;
      unsigned lock = reg_read(DH_CH_LOCK(c));
      if (lock != last[c])
        printf("channel %d: LOCK 0x%03x at %.2f ms after the first step, AGC gain %+.2f dB\n", c, lock,
               (tb_cycle() - start) / (double)DOUBLE_CYCLES_PER_MS, odd_gain_db(c));
      last[c] = lock;
      if (!((second_done >> c) & 1) && tb_cycle() >= second_at[c]) {
        gain_second[c] = odd_gain_db(c);
        between[c] = path_uncorrectable(c);
        path_report_meter(c, "between the steps");
        path_meter_start(c);
        dh_tx_step_now(c, -20);
        second_done |= 1 << c;
        printf("channel %d: second step down %.2f ms after the first, AGC gain %+.2f dB before the first step and "
               "%+.2f dB before the second\n",
               c, (tb_cycle() - start) / (double)DOUBLE_CYCLES_PER_MS, gain_before[c], gain_second[c]);
      }
      if (tb_cycle() < end_at[c]) continue;
      ended |= 1 << c;
      unsigned flagged_first = between[c] - before[c], flagged_second = path_uncorrectable(c) - between[c];
      double spacing = double_spacing_ms[c & 3];
      printf("channel %d (%s-QAM, %s): steps %.0f ms apart, gain %+.2f dB after both, %u and %u uncorrectable "
             "packets; the held gain is expected about %.1f dB below the gain after the second step against a "
             "margin of 25.96 dB\n",
             c, c >> 2 ? "32" : "16", (c & 1) ^ (c >> 2) ? "decision feedback" : "linear", spacing, odd_gain_db(c),
             flagged_first, flagged_second, 40 - 6.0206 / 64 * spacing * 1e3 / 64);
      path_report_meter(c, "after the second step");
      SW_CHECK(flagged_first <= ODD_FLAGGED_MAX && flagged_second <= ODD_FLAGGED_MAX,
               "channel %d: %u and %u uncorrectable packets after the steps, more than %d", c, flagged_first,
               flagged_second, ODD_FLAGGED_MAX);
      path_check_events(c, "after two steps down");
      SW_CHECK(!tb_lost(c), "channel %d: %d packets lost", c, tb_lost(c));
    }
  }
  for (int c = 0; c < PLAN_COUNT; c++) {
    unsigned status = path_status_seen[c] | reg_read(DH_CH_STATUS(c));
    if (((locked >> c) & 1) && !(status & DH_STATUS_AUTO_RESTART_MASK) && !tb_lost(c)) path_seq_counters(c);
    else if ((locked >> c) & 1) printf("channel %d: restarted or lost packets, counters not checked\n", c);
  }
}

/* LEVEL STEPS AND SETPOINT WRITES ON TWO CHANNELS */
/* The two-channel build carries two clean, noiseless channels at
   6.92 MBaud, roll-off 0.15 and linear equalization, with a clock offset
   within +-300 ppm and a carrier offset within +-2% of the symbol rate,
   both drawn from the seed per channel. Each is started by CTRL.ENABLE,
   left to the sequencer, and disturbed only once it holds LOCK.TS and has
   delivered its first TWO_PACKETS packets. LOCK, STATUS and AGC_GAIN of
   both channels are read from then on, every TWO_READ_CYCLES cycles in the
   runs with drawn dwells and every TWO_READ_MIN to TWO_READ_MAX cycles,
   drawn, in the ladder and order runs.

   Every step or write opens a window on its channel. A window meets the
   AGC note's rule when every read shows LOCK.TS and no LOCK bit falls,
   STATUS shows no lock fall, automatic restart or loss of signal, no
   packet is lost or differs from the model, and at most TWO_FLAGGED_MAX
   packets are uncorrectable. The note's window is TWO_NOTE_SYMBOLS. The
   runs with drawn dwells close a window at the channel's next step or
   write, 3,000 to 9,000 symbols after it, so a late loss is counted
   against the next window. The ladder judges every step over the full
   TWO_NOTE_SYMBOLS before the next. The sizes run takes the same course
   with a shorter window of TWO_SIZES_SYMBOLS, and the order run
   takes it at 16- and 32-QAM and then at 64- and 128-QAM with the full
   window. Every window prints a TWO-WINDOW line
   and every run a TWO-TALLY line per step size and direction or per
   write.

   In the setpoint runs the AGC_GAIN reads follow the applied setpoint Sa
   of the AGC note: a change of TWO_MOVE_MIN or more between two reads
   within TWO_MOVE_SLACK of 2 (L(Sa') - L(Sa)) is the next move of Sa
   toward SETPOINT, one eighth of Sa, and must come at least 17 gear
   updates after the last one. In the order runs every move of a write
   must be made within its window. The AGC trace follows the writes. */
#define TWO_PACKETS 13
#define TWO_READ_CYCLES 50
#define TWO_READ_MIN 100
#define TWO_READ_MAX 300
#define TWO_DWELL_MIN 3000
#define TWO_DWELL_MAX 8000
#define TWO_STEPS 8
#define TWO_FLAGGED_MAX 4
#define TWO_LOCK_SYMBOLS 60000
#define TWO_RELOCK_SYMBOLS 40000
#define TWO_PPM_MAX 300.0
#define TWO_CARRIER_MAX 0.02
#define TWO_WRITES 14
#define TWO_NOTE_SYMBOLS 12000
#define TWO_EARLY_SYMBOLS 4000 /* uncorrectable packets are printed at this point of a window too */
#define TWO_ORDER_WRITES 10
#define TWO_ORDER_SPACING 9000
#define TWO_SIZES_SYMBOLS 4000
#define TWO_ORDER_PAIRS 2
#define TWO_DRAIN_SYMBOLS 600
#define TWO_MOVE_MIN 68   /* 0.1 dB of AGC_GAIN */
#define TWO_MOVE_SLACK 16 /* a tracking update at SHIFT 6 and the rounding of G */
#define TWO_MOVE_SAMPLES (17 * 64)
#define TWO_TALLIES 32
#define TWO_LOCK_BITS                                                                                                \
  (DH_LOCK_AGC_MASK | DH_LOCK_TIMING_MASK | DH_LOCK_CARRIER_MASK | DH_LOCK_EQ_DD_MASK | DH_LOCK_FRAME_MASK |          \
   DH_LOCK_TS_MASK)
#define TWO_STATUS_EVENTS (PATH_LOCK_EVENTS & ~DH_STATUS_DEINT_LOST_MASK)

static const int two_start_dbfs[2] = {-12, -15};

/* setpoint offsets in dB: every 3,000 symbols, and every 8,000 symbols */
static const double two_writes_fast[TWO_WRITES] = {1.5, 0, -3, 0, 1.5, 0, -3, 0, 1.5, 0, -3, 0, 1.5, 0};
static const double two_writes_slow[TWO_WRITES] = {-2, 0, -2, 0, 2, 0, -3, 0, -3, 0, 1.5, 0, -1.5, 0};

/* ladder step sizes in dB, each down and back up */
static const double two_ladder_db[] = {1, 1.5, 3, 6, 10, 15, 20};
#define TWO_LADDER_SIZES ((int)(sizeof two_ladder_db / sizeof two_ladder_db[0]))

/* step sizes of the short-window run and of the order runs */
static const double two_sizes_db[] = {1, 1.5, 3, 6, 10};
#define TWO_SIZES ((int)(sizeof two_sizes_db / sizeof two_sizes_db[0]))
static const double two_orders_db[] = {3, 6, 10};
#define TWO_ORDER_SIZES ((int)(sizeof two_orders_db / sizeof two_orders_db[0]))

typedef struct {
  int count;        /* steps or writes made */
  int open;
  long start, end;  /* cycles at which the window opens and closes */
  double level_db;  /* input level against the start level */
  unsigned before;  /* uncorrectable packets at the window's start */
  int lost_before, errors_before; /* scoreboard errors are counted over both channels */
  unsigned last_lock, falls, status;
  long reads, unlocked_reads; /* reads in the window, and those without LOCK.TS */
  long early_end;   /* cycle TWO_EARLY_SYMBOLS into the window */
  int early_read;
  unsigned flagged_early;
  double first_fall; /* symbols into the window of the first LOCK fall, -1 none */
  int gain_start, gain_low, gain_high, gain_last;
  char what[64];
  char key[32];     /* tally: step size and direction, or write */
  int last_met;     /* verdict of the last closed window */

  /* setpoint moves */
  int follow;       /* AGC_GAIN is checked against the applied setpoint */
  unsigned applied, target;
  int moves, moves_due, move_errors, other;
  int moved_gain, other_gain; /* AGC_GAIN change by moves and by other rules in the window */
  long last_move;   /* cycle of the read that saw the last move, -1 none */
  int must_finish;  /* the window is long enough for every move */
} two_chan_t;

typedef struct {
  char key[32];
  int windows, met, fell, flagged_max;
  long flagged;
} two_tally_t;

static two_chan_t two_chan[2];
static two_tally_t two_tally[TWO_TALLIES];
static int two_tallies, two_windows, two_met;
static int two_orders[2];

static int two_gain(int chan) { return (int16_t)(reg_read(DH_CH_AGC_GAIN(chan)) & DH_AGC_GAIN_MASK); }

static double two_gain_db(int gain) { return 6.0206 * gain / 4096; }

static const char *two_order_name(int order) {
  static const char *names[] = {"16", "32", "64", "128", "256", "1024"};
  return order >= 0 && order <= DH_QAM1024 ? names[order] : "?";
}

static double two_uniform(uint64_t *draw) { return (double)(splitmix(draw) >> 11) / 9007199254740992.0; }

/* AGC log power of the AGC note (Logarithm), 10 fraction bits. */
static long two_log(unsigned long v) {
  if (!v) return 0;
  int p = 63 - __builtin_clzl(v);
  unsigned long t = p >= 9 ? (v >> (p - 9)) & 0x1FF : (v << (9 - p)) & 0x1FF;
  long r = (long)((t + 1) / 2);
  return 1024L * p + lround(1024 * log2(1 + r / 256.0));
}

/* The applied setpoint after one move toward s. */
static unsigned two_next_applied(unsigned applied, unsigned s) {
  unsigned move = applied / 8 > 1 ? applied / 8 : 1;
  if (s > applied) return applied + move < s ? applied + move : s;
  return applied - move > s ? applied - move : s;
}

static int two_moves_between(unsigned applied, unsigned s) {
  int moves = 0;
  while (applied != s) {
    applied = two_next_applied(applied, s);
    moves++;
  }
  return moves;
}

/* Starts both channels, waits for LOCK.TS and the first packets; returns
   the mask of channels ready for the run. */
static int two_start(uint64_t seed, plan_t plans[2], const int orders[2]) {
  uint64_t draw = seed * 0x9E3779B97F4A7C15ull;
  dh_tx_cfg_t cfg;
  int first[2] = {tb_packets(0), tb_packets(1)}; /* a later start counts its packets from here */
  SW_CHECK(channels == 2, "the run needs the two-channel build, this one has %d channels", channels);
  tb_sink_config(PATH_SINK_READY, 0);
  memset(two_tally, 0, sizeof two_tally);
  two_tallies = two_windows = two_met = 0;
  for (int c = 0; c < 2; c++) {
    double ppm = TWO_PPM_MAX * (2.0 * two_uniform(&draw) - 1);
    double carrier = TWO_CARRIER_MAX * (2.0 * two_uniform(&draw) - 1);
    plan_t plan = {orders[c], 1, 6.92e6, 0, ppm, carrier, 6, 0, 0, 0};
    plans[c] = plan;
    two_orders[c] = orders[c];
    path_tx_config(&plans[c], seed + (uint64_t)c, &cfg);
    path_draw_phases(&cfg);
    cfg.level_dbfs = two_start_dbfs[c];
    path_seq_start(c, &plans[c], &cfg, 0);
    memset(&two_chan[c], 0, sizeof two_chan[c]);
    two_chan[c].applied = two_chan[c].target = agc_setpoint(orders[c]);
    two_chan[c].last_move = -1;
    printf("channel %d: %s-QAM at 6.92 MBaud, linear, %+.0f ppm, carrier %+.4f of the symbol rate, from %d dBFS\n", c,
           two_order_name(orders[c]), ppm, carrier, two_start_dbfs[c]);
  }
  int locked = path_wait_lock(0x3, path_cycles_for(&plans[0], TWO_LOCK_SYMBOLS));
  SW_CHECK(locked == 0x3, "not both channels reached LOCK.TS within %d symbols", TWO_LOCK_SYMBOLS);
  long limit = path_cycles_for(&plans[0], TWO_PACKETS * 204.0 + 4000);
  for (long waited = 0; waited < limit; waited += PATH_POLL) {
    if ((!(locked & 1) || tb_packets(0) - first[0] >= TWO_PACKETS) &&
        (!(locked & 2) || tb_packets(1) - first[1] >= TWO_PACKETS))
      break;
    wait_cycles(PATH_POLL);
  }
  for (int c = 0; c < 2; c++) {
    if (!((locked >> c) & 1)) continue;
    unsigned status = reg_read(DH_CH_STATUS(c));
    int packets = tb_packets(c) - first[c];
    printf("channel %d: %d packets at %.0f symbols, STATUS 0x%08x before the run\n", c, packets,
           path_symbols(c, tb_cycle() - path_enabled[c]), status);
    SW_CHECK(packets >= TWO_PACKETS, "channel %d: only %d packets after LOCK.TS", c, packets);
    if (packets < TWO_PACKETS) locked &= ~(1 << c);
    path_clear_status(c);
    /* The scoreboard lets a lost packet pass, so that the window checks
       below can name the step or write that lost it. */
    tb_allow_loss(c);
    two_chan[c].last_lock = reg_read(DH_CH_LOCK(c));
    two_chan[c].gain_last = two_gain(c);
  }
  return locked;
}

static void two_open(int chan, const plan_t *p, long symbols, const char *what, const char *key) {
  two_chan_t *s = &two_chan[chan];
  path_clear_status(chan);
  s->before = path_uncorrectable(chan);
  s->lost_before = tb_lost(chan);
  s->errors_before = tb_errors();
  s->falls = 0;
  s->status = 0;
  s->reads = s->unlocked_reads = 0;
  s->first_fall = -1;
  s->early_read = 0;
  s->flagged_early = 0;
  s->gain_start = s->gain_low = s->gain_high = s->gain_last;
  s->moves = s->move_errors = s->other = 0;
  s->moved_gain = s->other_gain = 0;
  s->must_finish = 0;
  snprintf(s->what, sizeof s->what, "%s", what);
  snprintf(s->key, sizeof s->key, "%s", key);
  path_meter_start(chan);
  s->open = 1;
  s->start = tb_cycle();
  s->end = s->start + path_cycles_for(p, symbols * (1 + TWO_PPM_MAX * 1e-6));
  s->early_end = s->start + path_cycles_for(p, TWO_EARLY_SYMBOLS * (1 + TWO_PPM_MAX * 1e-6));
  s->count++;
}

/* A gain change between two reads in a setpoint run. One that is not the
   next move comes from another AGC rule (a further jump in SETTLE, and the
   ramp after it), which the AGC trace checks, so it is counted and printed
   only. */
static void two_follow(int chan, int delta) {
  two_chan_t *s = &two_chan[chan];
  long now = tb_cycle(), spacing = (long)TWO_MOVE_SAMPLES * 3 * channels - TWO_READ_MAX;
  unsigned next = two_next_applied(s->applied, s->target);
  int want = (int)(2 * (two_log(next) - two_log(s->applied)));
  if (s->applied == s->target || abs(delta - want) > TWO_MOVE_SLACK) {
    s->other++;
    s->other_gain += delta;
    printf("channel %d: AGC gain moved %+.3f dB, not the next setpoint move (%+.3f dB, Sa %u, SETPOINT %u), %s\n",
           chan, two_gain_db(delta), s->applied == s->target ? 0.0 : two_gain_db(want), s->applied, s->target,
           s->what);
    return;
  }
  int late = s->last_move < 0 || now - s->last_move >= spacing;
  printf("channel %d: setpoint move %u to %u, AGC gain %+.3f dB (%+.3f due), %ld cycles after the last\n", chan,
         s->applied, next, two_gain_db(delta), two_gain_db(want), s->last_move < 0 ? -1 : now - s->last_move);
  s->move_errors += !late;
  s->applied = next;
  s->moves++;
  s->moved_gain += want;
  s->last_move = now;
}

/* At a window's end the last moves may be below TWO_MOVE_MIN; they count
   as made when the gain change left over is nearer to them than to
   nothing. */
static void two_follow_rest(int chan) {
  two_chan_t *s = &two_chan[chan];
  int due = 0, moves = 0;
  unsigned applied = s->applied;
  while (applied != s->target) {
    unsigned next = two_next_applied(applied, s->target);
    int want = (int)(2 * (two_log(next) - two_log(applied)));
    if (abs(want) >= TWO_MOVE_MIN) return;
    due += want;
    moves++;
    applied = next;
  }
  int left = s->gain_last - s->gain_start - s->moved_gain - s->other_gain;
  if (moves && abs(left - due) < abs(left)) {
    printf("channel %d: %d setpoint moves below %.2f dB taken as made, %+.3f dB left over against %+.3f dB due\n",
           chan, moves, two_gain_db(TWO_MOVE_MIN), two_gain_db(left), two_gain_db(due));
    s->moves += moves;
    s->applied = applied;
  }
}

/* One read of LOCK, STATUS and AGC_GAIN. */
static void two_read(int chan) {
  two_chan_t *s = &two_chan[chan];
  unsigned lock = reg_read(DH_CH_LOCK(chan)), status = reg_read(DH_CH_STATUS(chan));
  int gain = two_gain(chan);
  unsigned fell = s->last_lock & ~lock & TWO_LOCK_BITS;
  double into = path_symbols(chan, (int)(tb_cycle() - s->start));
  if (fell && s->open)
    printf("channel %d: LOCK 0x%03x after 0x%03x at %.0f symbols into the %s, AGC gain %+.2f dB\n", chan, lock,
           s->last_lock, into, s->what, two_gain_db(gain));
  if (fell && s->open && s->first_fall < 0) s->first_fall = into;
  if (s->follow && abs(gain - s->gain_last) >= TWO_MOVE_MIN) two_follow(chan, gain - s->gain_last);
  s->falls |= fell;
  s->status |= status;
  s->reads += s->open;
  s->unlocked_reads += s->open && !(lock & DH_LOCK_TS_MASK);
  s->last_lock = lock;
  s->gain_last = gain;
  if (gain < s->gain_low) s->gain_low = gain;
  if (gain > s->gain_high) s->gain_high = gain;
  if (s->open && !s->early_read && tb_cycle() >= s->early_end) {
    s->flagged_early = path_uncorrectable(chan) - s->before;
    s->early_read = 1;
  }
}

static void two_count(const char *key, int met, int fell, unsigned flagged) {
  two_tally_t *t = NULL;
  for (int k = 0; k < two_tallies && !t; k++)
    if (!strcmp(two_tally[k].key, key)) t = &two_tally[k];
  if (!t && two_tallies < TWO_TALLIES) {
    t = &two_tally[two_tallies++];
    snprintf(t->key, sizeof t->key, "%s", key);
  }
  if (!t) return;
  t->windows++;
  t->met += met;
  t->fell += fell;
  t->flagged += flagged;
  if ((int)flagged > t->flagged_max) t->flagged_max = (int)flagged;
}

static void two_close(int chan) {
  two_chan_t *s = &two_chan[chan];
  path_meter_t *m = &path_meter[chan];
  unsigned flagged = path_uncorrectable(chan) - s->before;
  int lost = tb_lost(chan) - s->lost_before, wrong = tb_errors() - s->errors_before;
  unsigned events = s->status & TWO_STATUS_EVENTS;
  int met = !s->falls && !s->unlocked_reads && !events && !lost && !wrong && flagged <= TWO_FLAGGED_MAX;
  if (s->follow) two_follow_rest(chan);
  int unfinished = s->follow && s->must_finish && s->applied != s->target;
  if (!s->early_read) s->flagged_early = flagged;
  printf("channel %d: %s, %ld symbol errors in %ld matched symbols (%ld not matched), %ld held with %ld errors, "
         "MER %.2f dB over %ld unheld, %u uncorrectable packets\n",
         chan, s->what, m->errors, m->symbols, m->unmatched, m->held, m->held_errors, path_meter_mer(chan), m->measured,
         flagged);
  printf("channel %d: errors from decision %ld to %ld, last held %ld; AGC gain %+.2f dB at the start, %+.2f to %+.2f "
         "dB, %+.2f dB at the end\n",
         chan, m->first_error, m->last_error, m->last_held, two_gain_db(s->gain_start), two_gain_db(s->gain_low),
         two_gain_db(s->gain_high), two_gain_db(s->gain_last));
  printf("TWO-WINDOW chan=%d order=%s what=\"%s\" symbols=%.0f errors=%ld held=%ld uncorrectable=%u "
         "uncorrectable_%d=%u falls=0x%03x first_fall=%.0f unlocked=%ld/%ld events=0x%08x lost=%d wrong=%d",
         chan, two_order_name(two_orders[chan]), s->what, path_symbols(chan, (int)(tb_cycle() - s->start)), m->errors,
         m->held, flagged, TWO_EARLY_SYMBOLS, s->flagged_early, s->falls, s->first_fall, s->unlocked_reads, s->reads,
         events, lost, wrong);
  if (s->follow)
    printf(" moves=%d/%d move_errors=%d other_changes=%d", s->moves, s->moves_due, s->move_errors, s->other);
  printf(" met=%d\n", met);
  SW_CHECK(!s->falls, "channel %d: LOCK bits 0x%03x fell after the %s", chan, s->falls, s->what);
  SW_CHECK(!s->unlocked_reads, "channel %d: LOCK.TS clear in %ld of %ld reads after the %s", chan, s->unlocked_reads,
           s->reads, s->what);
  SW_CHECK(!events, "channel %d: STATUS 0x%08x after the %s", chan, events, s->what);
  SW_CHECK(flagged <= TWO_FLAGGED_MAX, "channel %d: %u uncorrectable packets after the %s, more than %d", chan, flagged,
           s->what, TWO_FLAGGED_MAX);
  SW_CHECK(!lost, "channel %d: %d packets lost after the %s", chan, lost, s->what);
  SW_CHECK(!wrong, "%d scoreboard errors during the %s of channel %d", wrong, s->what, chan);
  if (s->follow) {
    SW_CHECK(!s->move_errors, "channel %d: %d setpoint moves sooner than 17 gain updates after the last after the %s",
             chan, s->move_errors, s->what);
    SW_CHECK(!unfinished, "channel %d: AGC gain made %d of %d setpoint moves after the %s", chan, s->moves,
             s->moves_due, s->what);
  }
  two_count(s->key, met, s->falls != 0, flagged);
  s->last_met = met;
  s->open = 0;
  two_windows++;
  two_met += met;
}

static void two_finish(int locked, const char *what) {
  for (int k = 0; k < two_tallies; k++) {
    two_tally_t *t = &two_tally[k];
    printf("TWO-TALLY \"%s\": windows=%d met=%d lock_falls=%d uncorrectable=%ld uncorrectable_max=%d\n", t->key,
           t->windows, t->met, t->fell, t->flagged, t->flagged_max);
  }
  printf("TWO-SUMMARY %s: %d windows, %d met the level-step figure\n", what, two_windows, two_met);
  for (int c = 0; c < 2; c++)
    if ((locked >> c) & 1) {
      SW_CHECK(tb_lost(c) == 0, "channel %d: %d packets lost", c, tb_lost(c));
      if (!tb_lost(c)) path_seq_counters(c);
    }
}

/* Steps of x_db down and back up on both channels, each on its own dwell
   times. */
static void test_two_step(double x_db, int seed) {
  static const int orders[2] = {DH_QAM256, DH_QAM256};
  plan_t plans[2];
  uint64_t draw = 4100 + (uint64_t)lround(100 * x_db) + 1000 * (uint64_t)(seed - 1);
  int locked = two_start(draw, plans, orders);
  if (!locked) return;
  draw = draw * 0xBF58476D1CE4E5B9ull + 1;
  long dwell[2][TWO_STEPS];
  for (int c = 0; c < 2; c++)
    for (int k = 0; k < TWO_STEPS; k++)
      dwell[c][k] = k == TWO_STEPS - 1 ? TWO_DWELL_MAX
                                      : TWO_DWELL_MIN + (long)(splitmix(&draw) % (TWO_DWELL_MAX - TWO_DWELL_MIN + 1));

  int next = tb_cycle();
  for (;;) {
    int busy = 0;
    for (int c = 0; c < 2; c++) {
      two_chan_t *s = &two_chan[c];
      if (!((locked >> c) & 1)) continue;
      two_read(c);
      if (s->open && tb_cycle() >= s->end) two_close(c);
      if (!s->open && s->count < TWO_STEPS) {
        int down = s->level_db == 0;
        char what[48], key[32];
        snprintf(what, sizeof what, "%g dB step %s %d", x_db, down ? "down" : "up", s->count + 1);
        snprintf(key, sizeof key, "%g dB %s", x_db, down ? "down" : "up");
        two_open(c, &plans[c], dwell[c][s->count], what, key);
        dh_tx_step_now(c, down ? -x_db : x_db);
        s->level_db = down ? -x_db : 0;
      }
      busy |= s->open;
    }
    if (!busy) break;
    next += TWO_READ_CYCLES;
    if (next > tb_cycle()) wait_cycles(next - tb_cycle());
  }
  char what[32];
  snprintf(what, sizeof what, "%g dB steps", x_db);
  two_finish(locked, what);
}

/* Reads both channels every TWO_READ_MIN to TWO_READ_MAX cycles until the
   time given; returns early once both windows are closed and both channels
   hold LOCK.TS with TWO_PACKETS packets since their last rise or step. */
static int two_ladder_wait(int locked, long until, uint64_t *draw, int base[2], unsigned ts[2]) {
  for (;;) {
    int ready = 1;
    for (int c = 0; c < 2; c++) {
      two_chan_t *s = &two_chan[c];
      if (!((locked >> c) & 1)) continue;
      two_read(c);
      if (s->open && tb_cycle() >= s->end) two_close(c);
      unsigned held = s->last_lock & DH_LOCK_TS_MASK;
      if (held && !ts[c]) base[c] = tb_packets(c);
      ts[c] = held;
      ready &= !s->open && held && tb_packets(c) - base[c] >= TWO_PACKETS;
    }
    if (ready) return 1;
    if (tb_cycle() >= until) return 0;
    wait_cycles(TWO_READ_MIN + (int)(splitmix(draw) % (TWO_READ_MAX - TWO_READ_MIN + 1)));
  }
}

/* Both channels step down by X dB together, and back up once both hold
   LOCK.TS again and have sent TWO_PACKETS more packets, for every X of
   sizes. Each step is judged over the window symbols after it. With
   named set, the step names and tally keys carry each channel's order. The
   run ends at a step that leaves the channels without LOCK.TS and
   TWO_PACKETS packets within TWO_RELOCK_SYMBOLS of its window. */
static void two_ladder_steps(int locked, const plan_t plans[2], const double *sizes, int count, long window, int named,
                            uint64_t *draw) {
  int base[2];
  unsigned ts[2] = {DH_LOCK_TS_MASK, DH_LOCK_TS_MASK};
  SW_CHECK(2 * count <= DH_MAX_STEPS, "the transmitter takes %d level steps, the run needs %d", DH_MAX_STEPS,
           2 * count);
  for (int c = 0; c < 2; c++) base[c] = tb_packets(c);
  for (int k = 0; k < 2 * count; k++) {
    double x_db = sizes[k / 2];
    int down = !(k & 1);
    char what[2][48], key[32], step[64];
    if (named)
      snprintf(step, sizeof step, "%s- and %s-QAM %g dB step %s", two_order_name(plans[0].order),
               two_order_name(plans[1].order), x_db, down ? "down" : "up");
    else
      snprintf(step, sizeof step, "%g dB step %s", x_db, down ? "down" : "up");
    for (int c = 0; c < 2; c++) {
      const char *order = named ? two_order_name(plans[c].order) : NULL;
      snprintf(what[c], sizeof what[c], "%s%s%g dB step %s", order ? order : "", order ? "-QAM " : "", x_db,
               down ? "down" : "up");
      snprintf(key, sizeof key, "%s%s%g dB %s", order ? order : "", order ? "-QAM " : "", x_db, down ? "down" : "up");
      if ((locked >> c) & 1) {
        two_open(c, &plans[c], window, what[c], key);
        dh_tx_step_now(c, down ? -x_db : x_db);
        two_chan[c].level_db = down ? -x_db : 0;
        base[c] = tb_packets(c);
      }
    }
    long until = tb_cycle() + path_cycles_for(&plans[0], window + TWO_RELOCK_SYMBOLS);
    int ready = two_ladder_wait(locked, until, draw, base, ts);
    int met0 = ready && two_chan[0].last_met, met1 = ready && two_chan[1].last_met;
    printf("TWO-STEP what=\"%s\" chan0_met=%d chan1_met=%d met=%d\n", step, met0, met1, met0 && met1);
    SW_CHECK(ready, "not both channels hold LOCK.TS with %d packets since within %ld symbols of the %s", TWO_PACKETS,
             window + TWO_RELOCK_SYMBOLS, step);
    if (!ready) break;
  }
  for (int c = 0; c < 2; c++)
    if (two_chan[c].open) two_close(c);
}

/* The ladder of 1 to 20 dB, each step judged over the TWO_NOTE_SYMBOLS
   after it. */
static void test_two_ladder(int seed) {
  static const int orders[2] = {DH_QAM256, DH_QAM256};
  plan_t plans[2];
  uint64_t draw = 5900 + 1000 * (uint64_t)(seed - 1);
  int locked = two_start(draw, plans, orders);
  if (!locked) return;
  draw = draw * 0xBF58476D1CE4E5B9ull + 1;
  two_ladder_steps(locked, plans, two_ladder_db, TWO_LADDER_SIZES, TWO_NOTE_SYMBOLS, 0, &draw);
  two_finish(locked, "ladder of steps");
}

/* The sizes of 1 to 10 dB, each step judged over the TWO_SIZES_SYMBOLS
   after it. */
static void test_two_sizes(int seed) {
  static const int orders[2] = {DH_QAM256, DH_QAM256};
  plan_t plans[2];
  uint64_t draw = 7700 + 1000 * (uint64_t)(seed - 1);
  int locked = two_start(draw, plans, orders);
  if (!locked) return;
  draw = draw * 0xBF58476D1CE4E5B9ull + 1;
  two_ladder_steps(locked, plans, two_sizes_db, TWO_SIZES, TWO_SIZES_SYMBOLS, 0, &draw);
  two_finish(locked, "steps of 1 to 10 dB");
}

/* Stops both channels and lets their streams drain, so that the next start
   begins with a fresh transmitter, model stream and scoreboard. */
static void two_stop(const int orders[2]) {
  for (int c = 0; c < 2; c++) {
    tb_source_stop(c);
    reg_write(DH_CH_CTRL(c), 0);
  }
  wait_cycles((int)path_cycles_for(&path_plans[0], TWO_DRAIN_SYMBOLS));
  for (int c = 0; c < 2; c++) {
    dh_rx_retune(c, orders[c]);
    tb_restart_stream(c);
    dh_rx_flush(c);
    path_clear_status(c);
  }
}

/* Steps of 3, 6 and 10 dB at the lower orders, two orders at a time: 16-
   and 32-QAM, then after a stop 64- and 128-QAM, each step judged over the
   TWO_NOTE_SYMBOLS after it. */
static void test_two_orders(int seed) {
  static const int orders[TWO_ORDER_PAIRS][2] = {{DH_QAM16, DH_QAM32}, {DH_QAM64, DH_QAM128}};
  for (int pair = 0; pair < TWO_ORDER_PAIRS; pair++) {
    plan_t plans[2];
    uint64_t draw = 8300 + 100 * (uint64_t)pair + 1000 * (uint64_t)(seed - 1);
    char what[48];
    if (pair) two_stop(orders[pair]);
    int locked = two_start(draw, plans, orders[pair]);
    if (!locked) continue;
    draw = draw * 0xBF58476D1CE4E5B9ull + 1;
    two_ladder_steps(locked, plans, two_orders_db, TWO_ORDER_SIZES, TWO_NOTE_SYMBOLS, 1, &draw);
    snprintf(what, sizeof what, "steps on %s- and %s-QAM", two_order_name(orders[pair][0]),
             two_order_name(orders[pair][1]));
    two_finish(locked, what);
  }
}

/* Setpoint writes on both channels every spacing symbols, with offsets in
   dB for each channel. The last window lasts last symbols. */
static void test_two_setpoint(const int orders[2], const double *offsets[2], int writes, long spacing, long last,
                              uint64_t draw, int must_finish, const char *summary) {
  plan_t plans[2];
  int locked = two_start(draw, plans, orders);
  if (!locked) return;
  unsigned shift = DH_FIELD_GET(DH_CH_AGC_RESET, DH_AGC_SHIFT);
  for (int c = 0; c < 2; c++) two_chan[c].follow = 1;
  int next = tb_cycle();
  uint64_t reads = draw * 0xBF58476D1CE4E5B9ull + 1;
  for (;;) {
    int busy = 0;
    for (int c = 0; c < 2; c++) {
      two_chan_t *s = &two_chan[c];
      if (!((locked >> c) & 1)) continue;
      two_read(c);
      if (s->open && tb_cycle() >= s->end) two_close(c);
      if (!s->open && s->count < writes) {
        unsigned builtin = agc_setpoint(orders[c]);
        double d = offsets[c][s->count];
        long setpoint = lround(builtin * pow(10, d / 10));
        long limit = DH_AGC_SETPOINT_MASK >> DH_AGC_SETPOINT_SHIFT;
        /* SETPOINT has 16 bits, so a larger value is written as the largest. */
        if (setpoint > limit) setpoint = limit;
        char what[64], key[32];
        snprintf(what, sizeof what, "write %d of SETPOINT %ld (%+.2f dB)", s->count + 1, setpoint,
                 10 * log10((double)setpoint / builtin));
        snprintf(key, sizeof key, "%s-QAM write %d %+.2f dB", two_order_name(orders[c]), s->count + 1,
                 10 * log10((double)setpoint / builtin));
        two_open(c, &plans[c], s->count == writes - 1 ? last : spacing, what, key);
        s->target = (unsigned)setpoint;
        s->moves_due = two_moves_between(s->applied, s->target);
        s->must_finish = must_finish;
        reg_write(DH_CH_AGC(c), DH_FIELD_PREP(DH_AGC_SETPOINT, (unsigned)setpoint) | DH_FIELD_PREP(DH_AGC_SHIFT, shift));
      }
      busy |= s->open;
    }
    if (!busy) break;
    if (must_finish) {
      wait_cycles(TWO_READ_MIN + (int)(splitmix(&reads) % (TWO_READ_MAX - TWO_READ_MIN + 1)));
      continue;
    }
    next += TWO_READ_CYCLES;
    if (next > tb_cycle()) wait_cycles(next - tb_cycle());
  }
  two_finish(locked, summary);
}

/* Channel 0 at a lower order, channel 1 at 256-QAM: half the way up (at
   most 3 dB), 0, all the way up (6 dB or the field's limit), 0, -3, 0,
   -4.5, 0, -6 and 0 dB against each channel's built-in setpoint. */
static void test_two_setpoint_order(int order, int seed) {
  const int orders[2] = {order, DH_QAM256};
  double offsets[2][TWO_ORDER_WRITES];
  const double *lists[2] = {offsets[0], offsets[1]};
  for (int c = 0; c < 2; c++) {
    double limit = 10 * log10((double)(DH_AGC_SETPOINT_MASK >> DH_AGC_SETPOINT_SHIFT) / agc_setpoint(orders[c]));
    double top = limit < 6 ? limit : 6, half = top / 2 < 3 ? top / 2 : 3;
    const double list[TWO_ORDER_WRITES] = {half, 0, top, 0, -3, 0, -4.5, 0, -6, 0};
    memcpy(offsets[c], list, sizeof list);
  }
  uint64_t draw = 6300 + 10 * (uint64_t)order + 1000 * (uint64_t)(seed - 1);
  char summary[64];
  snprintf(summary, sizeof summary, "setpoint writes on %s- and 256-QAM every %d symbols", two_order_name(order),
           TWO_ORDER_SPACING);
  test_two_setpoint(orders, lists, TWO_ORDER_WRITES, TWO_ORDER_SPACING, TWO_NOTE_SYMBOLS, draw, 1, summary);
}

/* Names of the two-channel runs: agc_step_256_X (X in dB, 1p5 for 1.5),
   agc_step_256_ladder, agc_step_256_sizes, agc_step_orders, agc_setpoint_fast or _slow and agc_setpoint_32,
   _64 or _128, each with an optional @SEED. */
static int step_two_name(const char *test) {
  return !strncmp(test, "agc_step_256_", 13) || !strncmp(test, "agc_setpoint_", 13) ||
         !strncmp(test, "agc_step_orders", 15);
}

static int step_two_dispatch(const char *name) {
  static const int orders[2] = {DH_QAM256, DH_QAM256};
  char test[48];
  const char *at = strchr(name, '@');
  size_t length = at ? (size_t)(at - name) : strlen(name);
  int seed = at ? atoi(at + 1) : 1;
  if (!step_two_name(name) || length >= sizeof test) return 0;
  memcpy(test, name, length);
  test[length] = 0;
  SW_CHECK(seed >= 1, "test %s: seed must be 1 or more", name);
  if (!strcmp(test, "agc_setpoint_fast")) {
    const double *lists[2] = {two_writes_fast, two_writes_fast};
    test_two_setpoint(orders, lists, TWO_WRITES, 3000, TWO_DWELL_MAX, 4700 + 3000 + 1000 * (uint64_t)(seed - 1), 0,
                      "setpoint writes every 3,000 symbols");
  } else if (!strcmp(test, "agc_setpoint_slow")) {
    const double *lists[2] = {two_writes_slow, two_writes_slow};
    test_two_setpoint(orders, lists, TWO_WRITES, 8000, TWO_DWELL_MAX, 4700 + 8000 + 1000 * (uint64_t)(seed - 1), 0,
                      "setpoint writes every 8,000 symbols");
  } else if (!strcmp(test, "agc_setpoint_32"))
    test_two_setpoint_order(DH_QAM32, seed);
  else if (!strcmp(test, "agc_setpoint_64"))
    test_two_setpoint_order(DH_QAM64, seed);
  else if (!strcmp(test, "agc_setpoint_128"))
    test_two_setpoint_order(DH_QAM128, seed);
  else if (!strcmp(test, "agc_step_256_ladder"))
    test_two_ladder(seed);
  else if (!strcmp(test, "agc_step_256_sizes"))
    test_two_sizes(seed);
  else if (!strcmp(test, "agc_step_orders"))
    test_two_orders(seed);
  else if (!strcmp(test, "agc_step_256_1p5"))
    test_two_step(1.5, seed);
  else if (!strcmp(test, "agc_step_256_1") || !strcmp(test, "agc_step_256_2") || !strcmp(test, "agc_step_256_3") ||
           !strcmp(test, "agc_step_256_6") || !strcmp(test, "agc_step_256_10") || !strcmp(test, "agc_step_256_15"))
    test_two_step(atoi(test + 13), seed);
  else
    return 0;
  return 1;
}

/* TEST LIST */
static int step_dispatch(const char *test, long cycles) {
  if (!strcmp(test, "agc_step_odd"))
    test_agc_step_odd(cycles, 0);
  else if (!strncmp(test, "agc_step_odd_", 13) && test[13] >= '2' && test[13] <= '4' && !test[14])
    test_agc_step_odd(cycles, test[13] - '1');
  else if (!strcmp(test, "agc_double"))
    test_agc_double(cycles);
  else
    return step_two_dispatch(test);
  return 1;
}
