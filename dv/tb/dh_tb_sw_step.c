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
/* The two-channel build carries two noiseless 256-QAM channels at
   6.92 MBaud, roll-off 0.15 and linear equalization, with a clock offset
   within +-300 ppm and a carrier offset within +-2% of the symbol rate,
   both drawn from the seed per channel. Each is started by CTRL.ENABLE,
   left to the sequencer, and disturbed only once it holds LOCK.TS and has
   delivered its first TWO_PACKETS packets. LOCK, STATUS and AGC_GAIN of
   both channels are read every TWO_READ_CYCLES cycles from then on.

   In a step run the input of each channel steps down by X dB and back up,
   the dwell after every step drawn between TWO_DWELL_MIN and TWO_DWELL_MAX
   of its own symbols, TWO_STEPS steps a channel on its own clock. In a
   setpoint run the AGC register of both channels is written with SHIFT 6
   and SETPOINT = round(43,520 x 10^(d / 10)) at a fixed spacing, d taken
   from the run's list.

   Every step or write opens a window that lasts until the channel's next
   one (the last lasts TWO_DWELL_MAX symbols). A window meets the AGC
   note's level-step figure when every read shows LOCK.TS and no LOCK bit
   falls, STATUS shows no lock fall, automatic restart or loss of signal,
   no packet is lost or differs from the model, and at most
   TWO_FLAGGED_MAX packets are uncorrectable. Every window prints its
   symbol errors and uncorrectable packets. The AGC model takes a new
   setpoint only at an epoch, so the AGC trace of a channel ends at its
   first write. */
#define TWO_PACKETS 13
#define TWO_READ_CYCLES 50
#define TWO_DWELL_MIN 3000
#define TWO_DWELL_MAX 8000
#define TWO_STEPS 8
#define TWO_FLAGGED_MAX 4
#define TWO_LOCK_SYMBOLS 60000
#define TWO_PPM_MAX 300.0
#define TWO_CARRIER_MAX 0.02
#define TWO_WRITES 14
#define TWO_LOCK_BITS                                                                                                \
  (DH_LOCK_AGC_MASK | DH_LOCK_TIMING_MASK | DH_LOCK_CARRIER_MASK | DH_LOCK_EQ_DD_MASK | DH_LOCK_FRAME_MASK |          \
   DH_LOCK_TS_MASK)
#define TWO_STATUS_EVENTS (PATH_LOCK_EVENTS & ~DH_STATUS_DEINT_LOST_MASK)

static const int two_start_dbfs[2] = {-12, -15};

/* setpoint offsets in dB: every 3,000 symbols, and every 8,000 symbols */
static const double two_writes_fast[TWO_WRITES] = {1.5, 0, -3, 0, 1.5, 0, -3, 0, 1.5, 0, -3, 0, 1.5, 0};
static const double two_writes_slow[TWO_WRITES] = {-2, 0, -2, 0, 2, 0, -3, 0, -3, 0, 1.5, 0, -1.5, 0};

typedef struct {
  int count;        /* steps or writes made */
  int open;
  long start, end;  /* cycles at which the window opens and closes */
  int level_db;     /* input level against the start level */
  unsigned before;  /* uncorrectable packets at the window's start */
  int lost_before, errors_before; /* scoreboard errors are counted over both channels */
  unsigned last_lock, falls, status;
  long reads, unlocked_reads; /* reads in the window, and those without LOCK.TS */
  int gain_start, gain_low, gain_high, gain_last;
  char what[64];
} two_chan_t;

static two_chan_t two_chan[2];
static int two_windows, two_met;

static int two_gain(int chan) { return (int16_t)(reg_read(DH_CH_AGC_GAIN(chan)) & DH_AGC_GAIN_MASK); }

static double two_gain_db(int gain) { return 6.0206 * gain / 4096; }

/* Starts both channels, waits for LOCK.TS and the first packets; returns
   the mask of channels ready for the run. */
static int two_start(uint64_t seed, plan_t plans[2]) {
  uint64_t draw = seed * 0x9E3779B97F4A7C15ull;
  dh_tx_cfg_t cfg;
  SW_CHECK(channels == 2, "the run needs the two-channel build, this one has %d channels", channels);
  tb_sink_config(PATH_SINK_READY, 0);
  for (int c = 0; c < 2; c++) {
    double ppm = TWO_PPM_MAX * (2.0 * (double)(splitmix(&draw) >> 11) / 9007199254740992.0 - 1);
    double carrier = TWO_CARRIER_MAX * (2.0 * (double)(splitmix(&draw) >> 11) / 9007199254740992.0 - 1);
    plan_t plan = {DH_QAM256, 1, 6.92e6, 0, ppm, carrier, 6, 0, 0, 0};
    plans[c] = plan;
    path_tx_config(&plans[c], seed + (uint64_t)c, &cfg);
    path_draw_phases(&cfg);
    cfg.level_dbfs = two_start_dbfs[c];
    path_seq_start(c, &plans[c], &cfg, 0);
    memset(&two_chan[c], 0, sizeof two_chan[c]);
    printf("channel %d: 256-QAM at 6.92 MBaud, linear, %+.0f ppm, carrier %+.4f of the symbol rate, from %d dBFS\n",
           c, ppm, carrier, two_start_dbfs[c]);
  }
  int locked = path_wait_lock(0x3, path_cycles_for(&plans[0], TWO_LOCK_SYMBOLS));
  SW_CHECK(locked == 0x3, "not both channels reached LOCK.TS within %d symbols", TWO_LOCK_SYMBOLS);
  long limit = path_cycles_for(&plans[0], TWO_PACKETS * 204.0 + 4000);
  for (long waited = 0; waited < limit; waited += PATH_POLL) {
    if ((!(locked & 1) || tb_packets(0) >= TWO_PACKETS) && (!(locked & 2) || tb_packets(1) >= TWO_PACKETS)) break;
    wait_cycles(PATH_POLL);
  }
  for (int c = 0; c < 2; c++) {
    if (!((locked >> c) & 1)) continue;
    unsigned status = reg_read(DH_CH_STATUS(c));
    printf("channel %d: %d packets at %.0f symbols, STATUS 0x%08x before the run\n", c, tb_packets(c),
           path_symbols(c, tb_cycle() - path_enabled[c]), status);
    SW_CHECK(tb_packets(c) >= TWO_PACKETS, "channel %d: only %d packets after LOCK.TS", c, tb_packets(c));
    if (tb_packets(c) < TWO_PACKETS) locked &= ~(1 << c);
    path_clear_status(c);
    /* The scoreboard lets a lost packet pass, so that the window checks
       below can name the step or write that lost it. */
    tb_allow_loss(c);
    two_chan[c].last_lock = reg_read(DH_CH_LOCK(c));
    two_chan[c].gain_last = two_gain(c);
  }
  return locked;
}

static void two_open(int chan, const plan_t *p, long symbols, const char *what) {
  two_chan_t *s = &two_chan[chan];
  path_clear_status(chan);
  s->before = path_uncorrectable(chan);
  s->lost_before = tb_lost(chan);
  s->errors_before = tb_errors();
  s->falls = 0;
  s->status = 0;
  s->reads = s->unlocked_reads = 0;
  s->gain_start = s->gain_low = s->gain_high = s->gain_last;
  snprintf(s->what, sizeof s->what, "%s", what);
  path_meter_start(chan);
  s->open = 1;
  s->start = tb_cycle();
  s->end = s->start + path_cycles_for(p, symbols * (1 + TWO_PPM_MAX * 1e-6));
  s->count++;
}

/* One read of LOCK, STATUS and AGC_GAIN. */
static void two_read(int chan) {
  two_chan_t *s = &two_chan[chan];
  unsigned lock = reg_read(DH_CH_LOCK(chan)), status = reg_read(DH_CH_STATUS(chan));
  int gain = two_gain(chan);
  unsigned fell = s->last_lock & ~lock & TWO_LOCK_BITS;
  if (fell && s->open)
    printf("channel %d: LOCK 0x%03x after 0x%03x at %.0f symbols into the %s, AGC gain %+.2f dB\n", chan, lock,
           s->last_lock, path_symbols(chan, (int)(tb_cycle() - s->start)), s->what, two_gain_db(gain));
  s->falls |= fell;
  s->status |= status;
  s->reads += s->open;
  s->unlocked_reads += s->open && !(lock & DH_LOCK_TS_MASK);
  s->last_lock = lock;
  s->gain_last = gain;
  if (gain < s->gain_low) s->gain_low = gain;
  if (gain > s->gain_high) s->gain_high = gain;
}

static void two_close(int chan) {
  two_chan_t *s = &two_chan[chan];
  path_meter_t *m = &path_meter[chan];
  unsigned flagged = path_uncorrectable(chan) - s->before;
  int lost = tb_lost(chan) - s->lost_before, wrong = tb_errors() - s->errors_before;
  unsigned events = s->status & TWO_STATUS_EVENTS;
  int met = !s->falls && !s->unlocked_reads && !events && !lost && !wrong && flagged <= TWO_FLAGGED_MAX;
  printf("channel %d: %s, %ld symbol errors in %ld matched symbols (%ld not matched), %ld held with %ld errors, "
         "MER %.2f dB over %ld unheld, %u uncorrectable packets\n",
         chan, s->what, m->errors, m->symbols, m->unmatched, m->held, m->held_errors, path_meter_mer(chan), m->measured,
         flagged);
  printf("channel %d: errors from decision %ld to %ld, last held %ld; AGC gain %+.2f dB at the start, %+.2f to %+.2f "
         "dB, %+.2f dB at the end\n",
         chan, m->first_error, m->last_error, m->last_held, two_gain_db(s->gain_start), two_gain_db(s->gain_low),
         two_gain_db(s->gain_high), two_gain_db(s->gain_last));
  printf("TWO-WINDOW chan=%d what=\"%s\" errors=%ld held=%ld uncorrectable=%u falls=0x%03x unlocked=%ld/%ld "
         "events=0x%08x lost=%d wrong=%d met=%d\n",
         chan, s->what, m->errors, m->held, flagged, s->falls, s->unlocked_reads, s->reads, events, lost, wrong, met);
  SW_CHECK(!s->falls, "channel %d: LOCK bits 0x%03x fell after the %s", chan, s->falls, s->what);
  SW_CHECK(!s->unlocked_reads, "channel %d: LOCK.TS clear in %ld of %ld reads after the %s", chan, s->unlocked_reads,
           s->reads, s->what);
  SW_CHECK(!events, "channel %d: STATUS 0x%08x after the %s", chan, events, s->what);
  SW_CHECK(flagged <= TWO_FLAGGED_MAX, "channel %d: %u uncorrectable packets after the %s, more than %d", chan, flagged,
           s->what, TWO_FLAGGED_MAX);
  SW_CHECK(!lost, "channel %d: %d packets lost after the %s", chan, lost, s->what);
  SW_CHECK(!wrong, "%d scoreboard errors during the %s of channel %d", wrong, s->what, chan);
  s->open = 0;
  two_windows++;
  two_met += met;
}

static void two_finish(int locked, const char *what) {
  printf("TWO-SUMMARY %s: %d windows, %d met the level-step figure\n", what, two_windows, two_met);
  for (int c = 0; c < 2; c++)
    if ((locked >> c) & 1) {
      SW_CHECK(tb_lost(c) == 0, "channel %d: %d packets lost", c, tb_lost(c));
      if (!tb_lost(c)) path_seq_counters(c);
    }
}

/* Steps of x_db down and back up on both channels, each on its own dwell
   times. */
static void test_two_step(int x_db, int seed) {
  plan_t plans[2];
  uint64_t draw = 4100 + 100 * (uint64_t)x_db + 1000 * (uint64_t)(seed - 1);
  int locked = two_start(draw, plans);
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
        char what[48];
        snprintf(what, sizeof what, "%d dB step %s %d", x_db, down ? "down" : "up", s->count + 1);
        two_open(c, &plans[c], dwell[c][s->count], what);
        dh_tx_step_now(c, down ? -x_db : x_db);
        s->level_db += down ? -x_db : x_db;
      }
      busy |= s->open;
    }
    if (!busy) break;
    next += TWO_READ_CYCLES;
    if (next > tb_cycle()) wait_cycles(next - tb_cycle());
  }
  char what[32];
  snprintf(what, sizeof what, "%d dB steps", x_db);
  two_finish(locked, what);
}

/* Setpoint writes on both channels every spacing symbols. */
static void test_two_setpoint(const double *offsets, long spacing, int seed) {
  plan_t plans[2];
  uint64_t draw = 4700 + spacing + 1000 * (uint64_t)(seed - 1);
  int locked = two_start(draw, plans);
  if (!locked) return;
  unsigned shift = DH_FIELD_GET(DH_CH_AGC_RESET, DH_AGC_SHIFT), builtin = agc_setpoint(DH_QAM256);
  int next = tb_cycle();
  for (;;) {
    int busy = 0;
    for (int c = 0; c < 2; c++) {
      two_chan_t *s = &two_chan[c];
      if (!((locked >> c) & 1)) continue;
      two_read(c);
      if (s->open && tb_cycle() >= s->end) two_close(c);
      if (!s->open && s->count < TWO_WRITES) {
        double d = offsets[s->count];
        long setpoint = lround(builtin * pow(10, d / 10));
        long limit = DH_AGC_SETPOINT_MASK >> DH_AGC_SETPOINT_SHIFT;
        /* SETPOINT has 16 bits, so +2 dB (68,975) is written as the largest value, +1.78 dB. */
        if (setpoint > limit) setpoint = limit;
        char what[64];
        snprintf(what, sizeof what, "write %d of SETPOINT %ld (%+.2f dB)", s->count + 1, setpoint,
                 10 * log10((double)setpoint / builtin));
        two_open(c, &plans[c], s->count == TWO_WRITES - 1 ? TWO_DWELL_MAX : spacing, what);
        reg_write(DH_CH_AGC(c), DH_FIELD_PREP(DH_AGC_SETPOINT, (unsigned)setpoint) | DH_FIELD_PREP(DH_AGC_SHIFT, shift));
      }
      busy |= s->open;
    }
    if (!busy) break;
    next += TWO_READ_CYCLES;
    if (next > tb_cycle()) wait_cycles(next - tb_cycle());
  }
  two_finish(locked, spacing == 3000 ? "setpoint writes every 3,000 symbols" : "setpoint writes every 8,000 symbols");
}

/* Names of the two-channel runs: agc_step_256_X and agc_setpoint_fast or
   _slow, each with an optional @SEED. */
static int step_two_name(const char *test) {
  return !strncmp(test, "agc_step_256_", 13) || !strncmp(test, "agc_setpoint_", 13);
}

static int step_two_dispatch(const char *name) {
  char test[48];
  const char *at = strchr(name, '@');
  size_t length = at ? (size_t)(at - name) : strlen(name);
  int seed = at ? atoi(at + 1) : 1;
  if (!step_two_name(name) || length >= sizeof test) return 0;
  memcpy(test, name, length);
  test[length] = 0;
  SW_CHECK(seed >= 1, "test %s: seed must be 1 or more", name);
  if (!strcmp(test, "agc_setpoint_fast"))
    test_two_setpoint(two_writes_fast, 3000, seed);
  else if (!strcmp(test, "agc_setpoint_slow"))
    test_two_setpoint(two_writes_slow, 8000, seed);
  else if (!strcmp(test, "agc_step_256_3") || !strcmp(test, "agc_step_256_6") || !strcmp(test, "agc_step_256_10") ||
           !strcmp(test, "agc_step_256_15"))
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
