/* SIGNAL-PATH PROBE */
/* The probe reports every sample token of the chain (scheduler to matched
   filter, after each stage and ahead of the next stage's epoch gate), every
   decision and every restart pulse. Points are numbered in chain order. */
enum { PATH_SCHED, PATH_DECIM, PATH_AGC, PATH_INTERP, PATH_DEROT, PATH_MF, PATH_DEC, PATH_POINTS };

static const char *path_point_names[PATH_POINTS] = {"scheduler", "decimator", "AGC", "interpolator", "derotator",
                                                    "matched filter", "decision"};

#define PATH_KEEP 2048    /* values kept per point of a reference channel */
#define PATH_RESTARTS 160 /* restarts followed per run */
#define PATH_TIMING_POST 8 /* cycles from an on-time token at the detector to its timing post */

typedef struct {
  int re, im, flag; /* flag: strobe of a token, packed levels of a decision */
} path_value_t;

/* Per channel: the values of its current epoch at every point. */
typedef struct {
  int epoch[PATH_POINTS];
  long count[PATH_POINTS];
  path_value_t value[PATH_POINTS][PATH_KEEP];
  int last_strobe_cycle; /* last on-time token at the matched-filter output */
} path_record_t;

static path_record_t path_record[PLAN_COUNT];

/* One restart of the channel under test and what it met. */
typedef struct {
  int cycle, phase;
  int old_epoch;
  long stale[PATH_POINTS];  /* values of the old epoch at a point from the restart cycle on */
  int stale_last[PATH_POINTS]; /* cycles from the pulse to the last of them */
  int timing_in_flight;     /* an on-time token close enough that its post is still on its way */
  long compared[PATH_POINTS], differ[PATH_POINTS];
  int first_differ[PATH_POINTS];
} path_restart_t;

static int path_subject = -1, path_twin = -1; /* the restarted channel and its cold-started twin */
static int path_armed;                        /* restarts of the subject are followed */
static int path_last_pulse;                   /* probe cycle of the subject's last restart pulse */
static path_restart_t path_restarts[PATH_RESTARTS];
static int path_restart_count;

/* DECISION METER */
/* Decisions are matched to the transmitted symbols once an offset and a
   quadrant rotation are found that explain a window of them. A window with
   too many errors drops the match, and the search starts again. */
#define PATH_HISTORY 1024
#define PATH_SEARCH_WINDOW 64
#define PATH_SEARCH_SPAN 1000 /* transmitted symbols searched back from the newest */
#define PATH_CHECK_WINDOW 512

typedef struct {
  int epoch;
  long decisions;
  int hist_re[PATH_HISTORY], hist_im[PATH_HISTORY];
  int aligned;
  long offset;  /* decision d carries transmitted symbol d - offset */
  int rotation; /* quarter turns from the transmitted point to the decision */
  long window_count, window_errors;
  long realigned;

  /* tallies since the last path_meter_start */
  long symbols, errors, unmatched;
  long held, held_errors; /* decisions flagged by an AGC level step, and their errors */
  long seen;              /* decisions, matched or not */
  long first_error, last_error, last_held; /* decision numbers, -1 for none */
  double signal, error;   /* over unflagged decisions, as the MER window takes them */
  double last4_re, last4_im, turn_re, turn_im; /* z^4 of the last decision, sum of z^4 against the one before */
  long measured;
} path_meter_t;

static path_meter_t path_meter[PLAN_COUNT];

static void rotate_quarter(int *re, int *im, int turns) {
  for (int r = 0; r < (turns & 3); r++) {
    int swap = *re;
    *re = -*im;
    *im = swap;
  }
}

static int meter_matches(int chan, long offset, int rotation, long last) {
  path_meter_t *m = &path_meter[chan];
  int hits = 0;
  for (long d = last - PATH_SEARCH_WINDOW + 1; d <= last; d++) {
    int tr, ti, bits;
    if (!dh_tx_symbol(chan, d - offset, &tr, &ti, &bits)) return -1;
    rotate_quarter(&tr, &ti, rotation);
    hits += tr == m->hist_re[d % PATH_HISTORY] && ti == m->hist_im[d % PATH_HISTORY];
  }
  return hits;
}

/* An automatic restart starts the decision count again while the
   transmitter runs on, so the search follows the newest transmitted symbol
   rather than the decision count. */
static void meter_search(int chan) {
  path_meter_t *m = &path_meter[chan];
  long last = m->decisions - 1, newest = dh_tx_symbol_count(chan) - 1;
  int best = -1;
  for (long offset = last - newest; offset <= last - newest + PATH_SEARCH_SPAN; offset++)
    for (int rotation = 0; rotation < 4; rotation++) {
      int hits = meter_matches(chan, offset, rotation, last);
      if (hits > best) {
        best = hits;
        m->offset = offset;
        m->rotation = rotation;
      }
    }
  if (best >= PATH_SEARCH_WINDOW * 7 / 8) {
    m->aligned = 1;
    m->realigned++;
    m->window_count = m->window_errors = 0;
  }
}

static void meter_decision(int chan, int epoch, int in_re, int in_im, int re, int im, int hold) {
  path_meter_t *m = &path_meter[chan];
  if (epoch != m->epoch) {
    m->epoch = epoch;
    m->decisions = 0;
    m->aligned = 0;
  }
  long d = m->decisions++;
  m->hist_re[d % PATH_HISTORY] = re;
  m->hist_im[d % PATH_HISTORY] = im;

  double dr = 512.0 * re, di = 512.0 * im, er = in_re - dr, ei = in_im - di;
  long number = m->seen++;
  m->held += hold;

  /* The fourth power of the slicer input turns at four times the residual
     carrier frequency whatever the symbols, which needs no decision. */
  double zr = in_re / 512.0, zi = in_im / 512.0, sr = zr * zr - zi * zi, si = 2 * zr * zi;
  double fr = sr * sr - si * si, fi = 2 * sr * si;
  if (number > 0) {
    m->turn_re += fr * m->last4_re + fi * m->last4_im;
    m->turn_im += fi * m->last4_re - fr * m->last4_im;
  }
  m->last4_re = fr;
  m->last4_im = fi;
  if (hold) m->last_held = number;
  if (!hold) {
    m->signal += dr * dr + di * di;
    m->error += er * er + ei * ei;
    m->measured++;
  }

  if (!m->aligned) {
    if (m->decisions >= PATH_SEARCH_WINDOW && m->decisions % PATH_SEARCH_WINDOW == 0) meter_search(chan);
    if (!m->aligned) m->unmatched++;
    return;
  }
  int tr, ti, bits;
  if (!dh_tx_symbol(chan, d - m->offset, &tr, &ti, &bits)) {
    m->unmatched++;
    return;
  }
  rotate_quarter(&tr, &ti, m->rotation);
  int wrong = tr != re || ti != im;
  m->symbols++;
  m->errors += wrong;
  m->held_errors += wrong && hold;
  if (wrong) {
    if (m->first_error < 0) m->first_error = number;
    m->last_error = number;
  }
  m->window_count++;
  m->window_errors += wrong;
  if (m->window_count == PATH_CHECK_WINDOW) {
    if (m->window_errors > PATH_CHECK_WINDOW / 4) m->aligned = 0;
    m->window_count = m->window_errors = 0;
  }
}

static void path_meter_start(int chan) {
  path_meter_t *m = &path_meter[chan];
  m->symbols = m->errors = m->unmatched = m->measured = m->held = m->held_errors = m->seen = 0;
  m->first_error = m->last_error = m->last_held = -1;
  m->turn_re = m->turn_im = 0;
  m->signal = m->error = 0;
}

static double path_meter_mer(int chan) {
  path_meter_t *m = &path_meter[chan];
  return m->error > 0 ? 10 * log10(m->signal / m->error) : 99.0;
}

/* Carrier frequency left at the slicer input, in cycles per symbol (a
   fraction of the symbol rate), unambiguous within 1/8. */
static double path_meter_turn(int chan) {
  path_meter_t *m = &path_meter[chan];
  return atan2(m->turn_im, m->turn_re) / (8 * M_PI);
}

/* PROBE ENTRY POINTS */
void dh_path_restart(int chan, int cycle) {
  if (chan == path_subject) path_last_pulse = cycle;
  if (chan != path_subject || !path_armed || path_restart_count >= PATH_RESTARTS) return;
  path_restart_t *r = &path_restarts[path_restart_count++];
  memset(r, 0, sizeof *r);
  r->cycle = cycle;
  r->phase = ((cycle - 48 * chan) % 384 + 384) % 384;
  r->old_epoch = path_record[chan].epoch[PATH_SCHED];
  r->timing_in_flight = cycle - path_record[chan].last_strobe_cycle <= PATH_TIMING_POST;
  for (int p = 0; p < PATH_POINTS; p++) r->first_differ[p] = -1;
}

/* A value of the channel under test, in an epoch after a restart, against
   the twin's value at the same place of its first epoch. */
static void path_compare(int point, int epoch, long index, const path_value_t *value) {
  if (!path_armed || !path_restart_count || path_twin < 0) return;
  path_restart_t *r = &path_restarts[path_restart_count - 1];
  if (epoch == r->old_epoch) return;
  path_record_t *twin = &path_record[path_twin];
  if (index >= twin->count[point] || index >= PATH_KEEP) return;
  const path_value_t *expected = &twin->value[point][index];
  r->compared[point]++;
  if (expected->re != value->re || expected->im != value->im || expected->flag != value->flag) {
    if (r->differ[point]++ == 0) {
      r->first_differ[point] = (int)index;
      if (path_restart_count <= 8 || r->differ[PATH_DEC] + r->differ[PATH_MF] < 2)
        printf("path: restart %d (phase %d): %s value %ld is (%d, %d, %d), cold start (%d, %d, %d)\n",
               path_restart_count - 1, r->phase, path_point_names[point], index, value->re, value->im, value->flag,
               expected->re, expected->im, expected->flag);
    }
  }
}

static void path_value(int point, int chan, int epoch, int re, int im, int flag, int cycle) {
  path_record_t *rec = &path_record[chan];
  if (chan == path_subject && path_restart_count) {
    path_restart_t *r = &path_restarts[path_restart_count - 1];
    if (epoch == r->old_epoch && cycle >= r->cycle) {
      r->stale[point]++;
      r->stale_last[point] = cycle - r->cycle;
    }
  }
  /* The twin keeps its first epoch, even if the sequencer restarts it. */
  if (epoch != rec->epoch[point]) {
    if (chan == path_twin && rec->count[point] > 0) return;
    rec->epoch[point] = epoch;
    rec->count[point] = 0;
  }
  path_value_t value = {re, im, flag};
  if (chan == path_subject) path_compare(point, epoch, rec->count[point], &value);
  if (rec->count[point] < PATH_KEEP) rec->value[point][rec->count[point]] = value;
  rec->count[point]++;
}

/* Every value of the channels other than path_dump_skip, in the order each
   point produced them, for a comparison between runs. */
static FILE *path_dump;
static int path_dump_skip = -1;

void dh_path_token(int stage, int chan, int epoch, int data_valid, int strobe, int re, int im, int cycle) {
  if (chan < 0 || chan >= PLAN_COUNT || !data_valid) return;
  if (path_dump && chan != path_dump_skip) fprintf(path_dump, "%d %d %d %d %d\n", chan, stage, re, im, strobe);
  if (stage == PATH_MF && strobe) path_record[chan].last_strobe_cycle = cycle;
  path_value(stage, chan, epoch, re, im, strobe, cycle);
}

/* a test's own look at every decision, after the meter's */
static void (*path_decision_watch)(int chan, int in_re, int in_im, int re, int im, int hold);

void dh_path_decision(int chan, int epoch, int in_re, int in_im, int re, int im, int hold, int cycle) {
  if (chan < 0 || chan >= PLAN_COUNT) return;
  if (path_dump && chan != path_dump_skip)
    fprintf(path_dump, "%d %d %d %d %d\n", chan, PATH_DEC, in_re, in_im, (re & 0xFF) | (im & 0xFF) << 8);
  path_value(PATH_DEC, chan, epoch, in_re, in_im, (re & 0xFF) | (im & 0xFF) << 8, cycle);
  meter_decision(chan, epoch, in_re, in_im, re, im, hold);
  if (path_decision_watch) path_decision_watch(chan, in_re, in_im, re, im, hold);
}

/* CHANNEL SET-UP */
/* The transmitter as channel_start builds it, for a test to add to. */
static void path_tx_config(const plan_t *p, uint64_t seed, dh_tx_cfg_t *cfg) {
  dh_tx_defaults(cfg);
  cfg->order = p->order;
  cfg->symbol_rate = plan_exact_baud(p);
  cfg->es_n0_db = p->es_n0_db;
  cfg->clock_ppm = p->clock_ppm;
  cfg->carrier_hz = p->carrier_fraction * cfg->symbol_rate;
  cfg->timing_phase = open_loop_phase(p);
  cfg->rolloff = p->loaded ? srrc_rolloff : 0.15;
  cfg->invert = p->invert;
  cfg->filter_slot = 0;
  cfg->seed = seed;
}

/* channel_start, then the transmitter replaced by the given one before the
   source has drawn a sample from it. */
static void path_start(int chan, const plan_t *p, const dh_tx_cfg_t *cfg, int credit, long carrier_word) {
  channel_start(chan, p, cfg->seed, credit, carrier_word);
  dh_tx_init(chan, cfg);
}

/* Software RESTART of a running channel with its registers unchanged, so the
   write of CTRL is the only access and the pulse lands a fixed time after
   it. The source stops just before, and the new transmitter starts at its
   first sample after the pulse. */
static int path_write_latency = -1;

static void path_restart(int chan, const plan_t *p, const dh_tx_cfg_t *cfg, int closed) {
  tb_source_stop(chan);
  dh_tx_init(chan, cfg);
  setup_stage_models(chan, p, 0);
  if (closed) {
    dh_stage_clear(DH_STAGE_INTERP, chan);
    dh_stage_clear(DH_STAGE_DEROT, chan);
  }
  tb_restart_stream(chan);
  dh_rx_flush(chan);
  reg_write(DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK | DH_CTRL_RESTART_MASK);
  tb_source_start(chan, p->jitter);
}

/* COUNTERS AT THE END OF A RUN */
/* The output is held first, so that no packet ends between the sink's
   count and the SNAPSHOT. A few thousand cycles cannot fill a ring. */
static int path_output_held;

static void path_check_counters(int chan) {
  if (!path_output_held) {
    tb_sink_config(0, 0);
    wait_cycles(2000);
    path_output_held = 1;
  }
  check_counters(chan);
}

/* STALE SAMPLES AND LOOP POSTS */
/* Channel 2 is restarted again and again on the transmitter that channel 6
   was cold-started on. Each restart is aimed at a later phase of the frame,
   3 cycles (a beat) on from the last, so across the run samples, decisions and
   on-time tokens of the old epoch are still on their way at every stage
   when the pulse comes. After every restart, every value of the new epoch
   at every point of the chain (sample tokens from the scheduler to the
   matched filter, and decisions with their slicer input) must equal the
   twin's value at the same place. With the loops closed, a timing or phase
   error of the old epoch that reached a fresh mailbox would move the
   interpolator or derotator output. With the sequencer driving both
   channels, a lock post of the old epoch that counted towards a fresh lock
   run would change the loop controls early. In the LMS variant both channels
   run decision-directed LMS with decision feedback and the loops closed, so
   taps, feedback decisions and the equalizer's phase loop and frequency
   posts of the old epoch are in flight as well. */
enum { STALE_OPEN, STALE_CLOSED, STALE_SEQUENCER, STALE_LMS };
#define STALE_RESTARTS 128
#define STALE_STEP 3 /* cycles between the pulse phases of successive restarts */
#define STALE_SPACING 12000
#define STALE_MIN_COMPARED 300

static void test_stale(long cycles, int mode) {
  int closed = mode != STALE_OPEN;
  const int subject = 2, twin = 6;
  plan_t plan = {DH_QAM64, 1, 6.92e6, 0, 0, 0, 6, 8, 0, 0};
  plan_t plans[PLAN_COUNT];
  unsigned loops = DH_LOOPCTL_TIMING_ENABLE_MASK | DH_LOOPCTL_TIMING_TRACK_MASK | DH_LOOPCTL_CARRIER_ENABLE_MASK |
                   DH_LOOPCTL_CARRIER_TRACK_MASK;
  dh_tx_cfg_t cfg;
  (void)cycles;
  if (closed) {
    plan.es_n0_db = 26;
    plan.carrier_fraction = 0;
  }
  memcpy(plans, mixed_plans, sizeof plans);
  plans[subject] = plans[twin] = plan;
  need_alignment = 1;
  tb_sink_config(80, 0xFF);
  path_subject = subject;
  path_twin = twin;

  /* In the sequencer variant every channel runs the twin's plan under the
     sequencer, each on its own stream, because the carrier frequency loop
     of a channel is not independent of a neighbour on another plan, which
     test-tb-neighbour shows on its own. */
  for (int c = 0; c < PLAN_COUNT; c++) {
    if (c == twin || c == subject || mode == STALE_SEQUENCER) {
      path_tx_config(&plan, c == twin ? 3200 : c == subject ? 3100 : 3000 + (uint64_t)c, &cfg);
      if (mode == STALE_CLOSED) loopctl_at_start = loops;
      if (mode == STALE_LMS) {
        loopctl_at_start = loops | DH_FIELD_PREP(DH_LOOPCTL_EQ_MODE, DH_EQ_MODE_LMS);
        dfe_at_start = 1;
      }
      sequencer_at_start = mode == STALE_SEQUENCER;
      path_start(c, &plan, &cfg, 1, 0);
      if (closed) {
        dh_stage_clear(DH_STAGE_INTERP, c);
        dh_stage_clear(DH_STAGE_DEROT, c);
      }
    } else {
      channel_start(c, &mixed_plans[c], 3000 + (uint64_t)c, 1, 0);
    }
  }
  wait_cycles(30000);

  /* The pulse lands a fixed time after the write starts, in the probe's
     count of cycles, which a first restart outside the count measures. */
  path_tx_config(&plan, 3200, &cfg);
  cfg.stream_of = twin + 1;
  int start = tb_cycle();
  path_restart(subject, &plan, &cfg, closed);
  path_write_latency = path_last_pulse - start;
  wait_cycles(STALE_SPACING);
  path_armed = 1;
  for (int k = 0; k < STALE_RESTARTS; k++) {
    int target = STALE_STEP * k + 48 * subject;
    wait_cycles(((target - (tb_cycle() + path_write_latency)) % 384 + 384) % 384);
    path_restart(subject, &plan, &cfg, closed);
    wait_cycles(STALE_SPACING);
  }

  /* The restarts above send the twin's packets, which name the twin's
     channel, so the channel ends on a stream of its own. */
  path_armed = 0;
  path_tx_config(&plan, 3300, &cfg);
  path_restart(subject, &plan, &cfg, closed);
  /* Acquisition is not what the sequencer variant checks, so its two
     channels need deliver nothing, and what they deliver is still checked. */
  plans[subject].packets = plans[twin].packets = mode == STALE_SEQUENCER ? -1 : 6;
  if (mode == STALE_SEQUENCER)
    for (int c = 0; c < PLAN_COUNT; c++) plans[c].packets = -1;
  wait_base[subject] = tb_packets(subject);
  SW_CHECK(wait_for_packets(0xFF, plans, 1500000), "not every channel delivered its packets");

  /* every restart matched the cold start */
  long stale_restarts[PATH_POINTS] = {0}, timing_restarts = 0;
  int clean = 0;
  for (int k = 0; k < path_restart_count; k++) {
    path_restart_t *r = &path_restarts[k];
    int ok = 1;
    for (int p = 0; p < PATH_POINTS; p++) {
      stale_restarts[p] += r->stale[p] > 0;
      ok &= r->differ[p] == 0 && r->compared[p] >= (p == PATH_DEC ? STALE_MIN_COMPARED / 2 : STALE_MIN_COMPARED);
    }
    timing_restarts += r->timing_in_flight;
    printf("restart %d at cycle %d, phase %d: old-epoch values after the pulse %ld %ld %ld %ld %ld %ld %ld, timing "
           "post %s, compared %ld %ld %ld %ld %ld %ld %ld, differing %ld %ld %ld %ld %ld %ld %ld\n",
           k, r->cycle, r->phase, r->stale[0], r->stale[1], r->stale[2], r->stale[3], r->stale[4], r->stale[5],
           r->stale[6], r->timing_in_flight ? "in flight" : "none", r->compared[0], r->compared[1], r->compared[2],
           r->compared[3], r->compared[4], r->compared[5], r->compared[6], r->differ[0], r->differ[1], r->differ[2],
           r->differ[3], r->differ[4], r->differ[5], r->differ[6]);
    if (!ok || r->stale[PATH_DEC])
      printf("restart %d: first differing value at each point %d %d %d %d %d %d %d, last old-epoch value %d %d %d %d "
             "%d %d %d cycles after the pulse\n",
             k, r->first_differ[0], r->first_differ[1], r->first_differ[2], r->first_differ[3], r->first_differ[4],
             r->first_differ[5], r->first_differ[6], r->stale_last[0], r->stale_last[1], r->stale_last[2],
             r->stale_last[3], r->stale_last[4], r->stale_last[5], r->stale_last[6]);
    SW_CHECK(ok, "restart %d at phase %d: the new epoch differs from the cold start or was too short to compare", k,
             r->phase);
    clean += ok;
  }
  printf("%d of %d restarts equal to the cold start; restarts with old-epoch values after the pulse: scheduler %ld, "
         "decimator %ld, AGC %ld, interpolator %ld, derotator %ld, matched filter %ld, decisions %ld; with a timing "
         "post in flight %ld\n",
         clean, path_restart_count, stale_restarts[0], stale_restarts[1], stale_restarts[2], stale_restarts[3],
         stale_restarts[4], stale_restarts[5], stale_restarts[6], timing_restarts);
  SW_CHECK(path_restart_count == STALE_RESTARTS, "%d restart pulses seen for %d writes", path_restart_count,
           STALE_RESTARTS);
  for (int p = PATH_SCHED; p <= PATH_DEC; p++)
    SW_CHECK(stale_restarts[p] > 0, "no restart found old-epoch values at the %s output, so that gate was not tested",
             path_point_names[p]);
  if (mode == STALE_CLOSED || mode == STALE_LMS) SW_CHECK(timing_restarts > 0, "no restart had a timing post in flight");

  /* A beat that meets an automatic restart is dropped and counted, and the
     run does not know how many did, so those channels' counters are not
     checked. */
  for (int c = 0; c < PLAN_COUNT; c++) {
    if (mode == STALE_SEQUENCER && (reg_read(DH_CH_STATUS(c)) & DH_STATUS_AUTO_RESTART_MASK))
      printf("channel %d: restarted by the sequencer, counters not checked\n", c);
    else
      path_check_counters(c);
  }
}

/* NEIGHBOURS OF THE CARRIER FREQUENCY LOOP */
/* Channels 2 and 6 are cold-started on the same samples with the timing and
   carrier loops closed on their acquisition gears (the frequency detector),
   and every value of channel 2 at every point must equal channel 6's. Every
   other channel sends the same samples with the same loops, except channel
   3, which runs 128-QAM at 4 MBaud, inverted, with its loops open. A
   channel's data must not depend on another channel's input. */
static void test_neighbour(long cycles) {
  const int subject = 2, twin = 6, other = 3;
  plan_t plan = {DH_QAM64, 1, 6.92e6, 26, 0, 0, 6, 0, 0, 0};
  dh_tx_cfg_t cfg;
  need_alignment = 1;
  tb_sink_config(80, 0xFF);
  path_subject = subject;
  path_twin = twin;
  static const int order[PLAN_COUNT] = {0, 1, 3, 4, 5, 6, 2, 7}; /* the twin before the subject */
  for (int k = 0; k < PLAN_COUNT; k++) {
    int c = order[k];
    if (c == other) {
      channel_start(c, &mixed_plans[c], 3000 + (uint64_t)c, 1, 0);
      continue;
    }
    path_tx_config(&plan, 3200, &cfg);
    if (c != twin) cfg.stream_of = twin + 1;
    if (c == subject) path_armed = 1;
    loopctl_at_start = DH_LOOPCTL_TIMING_ENABLE_MASK | DH_LOOPCTL_CARRIER_ENABLE_MASK;
    path_start(c, &plan, &cfg, 1, 0);
    dh_stage_clear(DH_STAGE_INTERP, c);
    dh_stage_clear(DH_STAGE_DEROT, c);
  }
  wait_cycles((int)cycles);
  path_armed = 0;

  path_restart_t *r = &path_restarts[0];
  int ok = path_restart_count == 1;
  for (int p = 0; p < PATH_POINTS; p++) {
    printf("%s: %ld values of channel %d compared with channel %d, %ld differ\n", path_point_names[p], r->compared[p],
           subject, twin, r->differ[p]);
    ok &= r->differ[p] == 0 && r->compared[p] >= (p == PATH_DEC ? 1000 : 2000);
  }
  SW_CHECK(ok, "channel %d differs from channel %d on the same samples, or too few values were compared", subject,
           twin);
}

/* SEQUENCER RUNS */
/* Channels are left to the acquisition sequencer from their start, and
   software writes only what it must: the map, the loaded set where one is
   used, MODE, RATIO and CTRL.ENABLE. Every other register keeps its reset
   value, so the AGC runs on its built-in setpoint and reset SHIFT. */
#define PATH_LOCK_EVENTS                                                                                             \
  (DH_STATUS_FRAME_LOCK_FALL_MASK | DH_STATUS_TS_LOCK_FALL_MASK | DH_STATUS_AGC_LOCK_FALL_MASK |                    \
   DH_STATUS_TIMING_LOCK_FALL_MASK | DH_STATUS_CARRIER_LOCK_FALL_MASK | DH_STATUS_EQ_DD_FALL_MASK |                 \
   DH_STATUS_AUTO_RESTART_MASK | DH_STATUS_LOS_MASK | DH_STATUS_DEINT_LOST_MASK)
#define PATH_POLL 10000

static int path_enabled[PLAN_COUNT]; /* cycle of the channel's start */
static unsigned path_status_seen[PLAN_COUNT]; /* STATUS bits cleared since the start */
static int path_locked[PLAN_COUNT];  /* cycle LOCK.TS was first seen, -1 before */
static plan_t path_plans[PLAN_COUNT];

/* Decimator, AGC and matched-filter models, which need no loop. A running
   channel takes them at its next epoch. */
static void path_stage_models(int chan, const plan_t *p) {
  dh_stage_cfg_t agc;
  memset(&agc, 0, sizeof agc);
  agc.exact = 1;
  agc.agc_setpoint = (int)agc_setpoint(p->order);
  agc.agc_shift = (int)DH_FIELD_GET(DH_CH_AGC_RESET, DH_AGC_SHIFT);
  agc.agc_ratio = (long)plan_step(p);
  dh_stage_setup(DH_STAGE_AGC, chan, &agc);
  setup_decim_mf_models(chan, p);
}

/* The symbol timing and carrier phase at the first sample, drawn from the
   seed, since a sequencer run needs no alignment. */
static void path_draw_phases(dh_tx_cfg_t *cfg) {
  uint64_t draw = cfg->seed * 0x9E3779B97F4A7C15ull;
  cfg->timing_phase = (double)(draw >> 40) / 16777216.0;
  cfg->carrier_phase = 2 * M_PI * (double)((draw >> 16) & 0xFFFFFF) / 16777216.0;
}

static void path_seq_start(int chan, const plan_t *p, const dh_tx_cfg_t *cfg, int dfe) {
  dh_rx_cfg_t rx_cfg = {p->order, 3, 3};
  if (p->loaded && !srrc_ready) read_srrc_set();
  dh_tx_init(chan, cfg);
  if (!rx_started[chan]) dh_rx_init(chan, &rx_cfg);
  rx_started[chan] = 1;
  path_stage_models(chan, p);

  map_load(chan, p->order);
  for (int k = 0; p->loaded && k < (int)DH_SRRC_WORDS; k++)
    reg_write(DH_CH_SRRC(chan, k), (unsigned)srrc_loaded[k] & DH_SRRC_COEF_MASK);
  unsigned mode = DH_FIELD_PREP(DH_MODE_ORDER, p->order) | DH_FIELD_PREP(DH_MODE_DECIM, decim_code(p->decim)) |
                  DH_FIELD_PREP(DH_MODE_ROLLOFF_LOADED, p->loaded) | DH_FIELD_PREP(DH_MODE_INVERT, p->invert) |
                  DH_FIELD_PREP(DH_MODE_DFE, dfe);
  reg_write(DH_CH_MODE(chan), mode);
  reg_write(DH_CH_RATIO(chan), plan_step(p));
  reg_write(DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK);
  unsigned active = reg_read(DH_CH_ACTIVE_MODE(chan));
  SW_CHECK(active == (mode | DH_ACTIVE_MODE_RUNNING_MASK), "channel %d: ACTIVE_MODE 0x%08x after the start, MODE 0x%08x",
           chan, active, mode);
  tb_source_start(chan, p->jitter);
  tb_expect(chan, 1, 0);

  path_plans[chan] = *p;
  path_status_seen[chan] = 0;
  path_enabled[chan] = tb_cycle();
  path_locked[chan] = -1;
}

/* Clock cycles per second of a channel's time: a smaller build takes each
   channel's samples at a faster cadence, one every 3 x NUM_CHANNELS cycles. */
static double path_cycle_rate(void) { return 384e6 * channels / PLAN_COUNT; }

static long path_cycles_for(const plan_t *p, double symbols) {
  return (long)(symbols * path_cycle_rate() / plan_exact_baud(p));
}

static double path_symbols(int chan, int cycles) {
  const plan_t *p = &path_plans[chan];
  return cycles * plan_exact_baud(p) * (1 + p->clock_ppm * 1e-6) / path_cycle_rate();
}

/* Polls LOCK until every channel of the mask shows TS or the limit passes;
   the meter of a channel starts when its lock is seen. Returns the mask of
   locked channels. */
static int path_wait_lock(int mask, long limit_cycles) {
  int locked = 0;
  unsigned last[PLAN_COUNT];
  for (int c = 0; c < PLAN_COUNT; c++) {
    last[c] = ~0u;
    if (((mask >> c) & 1) && path_locked[c] >= 0) locked |= 1 << c;
  }
  for (long waited = 0; locked != mask && waited < limit_cycles; waited += PATH_POLL) {
    wait_cycles(PATH_POLL);
    for (int c = 0; c < PLAN_COUNT; c++) {
      if (!((mask >> c) & 1) || ((locked >> c) & 1)) continue;
      unsigned lock = reg_read(DH_CH_LOCK(c));
      if (lock != last[c]) {
        printf("channel %d: LOCK 0x%03x at %.0f symbols, MER %.1f dB and carrier left at the slicer %+.4f of the "
               "symbol rate over %ld decisions since the last change\n",
               c, lock, path_symbols(c, tb_cycle() - path_enabled[c]), path_meter_mer(c), path_meter_turn(c),
               path_meter[c].measured);
        path_meter_start(c);
      }
      last[c] = lock;
      if (lock & DH_LOCK_TS_MASK) {
        locked |= 1 << c;
        path_locked[c] = tb_cycle();
        path_meter_start(c);
        printf("channel %d: LOCK.TS after %.0f symbols\n", c, path_symbols(c, path_locked[c] - path_enabled[c]));
      }
    }
  }
  for (int c = 0; c < PLAN_COUNT; c++)
    if (((mask >> c) & 1) && !((locked >> c) & 1)) {
      unsigned lock = reg_read(DH_CH_LOCK(c));
      printf("channel %d: no LOCK.TS after %.0f symbols, LOCK 0x%03x (state %u), MER %.1f dB over %ld decisions\n", c,
             path_symbols(c, tb_cycle() - path_enabled[c]), lock, DH_FIELD_GET(lock, DH_LOCK_SEQ_STATE),
             path_meter_mer(c), path_meter[c].measured);
    }
  return locked;
}

/* Waits until every channel of the mask has matched at least the given
   number of decisions to the transmitter since its meter started. */
static int path_wait_symbols(int mask, long symbols, long limit_cycles) {
  for (long waited = 0; waited < limit_cycles; waited += PATH_POLL) {
    int done = 1;
    for (int c = 0; c < PLAN_COUNT; c++)
      if ((mask >> c) & 1) done &= path_meter[c].symbols >= symbols;
    if (done) return 1;
    wait_cycles(PATH_POLL);
  }
  return 0;
}

static unsigned path_uncorrectable(int chan) {
  reg_write(DH_SNAPSHOT, DH_FIELD_PREP(DH_SNAPSHOT_CHANNEL, chan));
  return reg_read(DH_CH_CNT_UNCORR_PKTS(chan));
}

static void path_report_meter(int chan, const char *when) {
  path_meter_t *m = &path_meter[chan];
  printf("channel %d %s: MER %.2f dB over %ld decisions, %ld symbol errors in %ld matched (SER %.2e), %ld unmatched, "
         "%ld realigned since the start\n",
         chan, when, path_meter_mer(chan), m->measured, m->errors, m->symbols,
         m->symbols ? (double)m->errors / m->symbols : 0.0, m->unmatched, m->realigned);
}

static void path_clear_status(int chan) {
  path_status_seen[chan] |= reg_read(DH_CH_STATUS(chan));
  reg_write(DH_CH_STATUS(chan), DH_STATUS_ALL_MASK);
}

/* A beat that meets an automatic restart is dropped and counted, and the
   run cannot tell how many did, so the counters of a channel that the
   sequencer restarted are left unchecked, and the run says so. The model
   decodes a packet as its last byte leaves the deinterleaver,
   and the design after the shared decoder's pipeline and queue, so the RS
   counters are compared PATH_QUIET cycles after a packet of the channel
   left, well before its next one, with the output held only for the read. */
#define PATH_QUIET 5000
#define PATH_QUIET_LIMIT 200000
#define PATH_SINK_READY 90

static void path_seq_counters(int chan) {
  unsigned status = path_status_seen[chan] | reg_read(DH_CH_STATUS(chan));
  if (status & DH_STATUS_AUTO_RESTART_MASK) {
    printf("channel %d: restarted by the sequencer, counters not checked\n", chan);
    return;
  }
  dh_rx_counts_t counts;
  dh_rx_counts(chan, &counts);
  uint32_t before = counts.packets;
  for (long waited = 0; counts.packets == before && waited < PATH_QUIET_LIMIT; waited += 200) {
    wait_cycles(200);
    dh_rx_counts(chan, &counts);
  }
  wait_cycles(PATH_QUIET);
  tb_sink_config(0, 0);
  wait_cycles(2000);
  check_counters(chan);
  tb_sink_config(PATH_SINK_READY, 0);
}

/* Lock events since the last clear must be none. */
static void path_check_events(int chan, const char *when) {
  unsigned status = reg_read(DH_CH_STATUS(chan)), lock = reg_read(DH_CH_LOCK(chan));
  printf("channel %d %s: STATUS 0x%08x, LOCK 0x%03x\n", chan, when, status, lock);
  SW_CHECK(!(status & PATH_LOCK_EVENTS), "channel %d %s: lock events in STATUS 0x%08x", chan, when,
           status & PATH_LOCK_EVENTS);
  SW_CHECK(lock & DH_LOCK_TS_MASK, "channel %d %s: LOCK.TS clear", chan, when);
}

/* AGC STEPS */
/* 16- and 256-QAM at 6.92 MBaud, +1,000 ppm and 2% carrier offset, linear
   and decision feedback, on eight channels: bit 0 of the channel starts it
   at -32 dBFS (step up first) or -12 dBFS (step down first), bit 1 selects
   decision feedback and bit 2 256-QAM. Once all hold LOCK.TS and a quiet
   stretch has shown no lock event, each channel steps by 20 dB and back,
   twice, AGC_STEP_SYMBOLS apart. After each step no lock event may be
   raised and LOCK.TS must hold, and the AGC note allows at most
   AGC_STEP_FLAGGED_MAX uncorrectable packets in the AGC_STEP_SYMBOLS after
   it. Symbol errors, held decisions and the MER of unheld decisions are
   printed for every step. The four runs differ in their transmitter seeds
   only. */
#define AGC_STEP_SYMBOLS 12000
#define AGC_STEPS 4              /* per channel, at most the transmitter's DH_MAX_STEPS */
#define AGC_STEP_QUIET 3000      /* symbols without a step before the first */
#define AGC_STEP_FLAGGED_MAX 4
#define AGC_STEP_LOCK_SYMBOLS 60000

static void test_agc_step(long cycles, uint64_t seed, int low_order, int high_order) {
  plan_t plans[2] = {{low_order, 1, 6.92e6, 0, 1000, 0.02, 6, 0, 0, 0},
                     {high_order, 1, 6.92e6, 0, 1000, 0.02, 6, 0, 0, 0}};
  dh_tx_cfg_t cfg;
  (void)cycles;
  tb_sink_config(PATH_SINK_READY, 0);
  for (int c = 0; c < PLAN_COUNT; c++) {
    path_tx_config(&plans[c >> 2], seed + (uint64_t)c, &cfg);
    path_draw_phases(&cfg);
    cfg.level_dbfs = c % 2 ? -12 : -32;
    path_seq_start(c, &plans[c >> 2], &cfg, (c >> 1) & 1);
  }
  /* Channels that lock go on, so that a run with one unlocked channel
     still measures the others. */
  int locked = path_wait_lock(0xFF, path_cycles_for(&plans[0], AGC_STEP_LOCK_SYMBOLS));
  SW_CHECK(locked == 0xFF, "not every channel reached LOCK.TS within %d symbols", AGC_STEP_LOCK_SYMBOLS);
  if (!locked) return;
  for (int c = 0; c < PLAN_COUNT; c++) path_clear_status(c);
  wait_cycles((int)path_cycles_for(&plans[0], AGC_STEP_QUIET));
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((locked >> c) & 1) path_check_events(c, "before the steps");

  long worst_flagged[2] = {0, 0}, worst_errors[2] = {0, 0};
  int steps[2] = {0, 0};
  for (int step = 0; step < AGC_STEPS; step++) {
    unsigned before[PLAN_COUNT];
    for (int c = 0; c < PLAN_COUNT; c++) {
      if (!((locked >> c) & 1)) continue;
      path_clear_status(c);
      before[c] = path_uncorrectable(c);
      path_meter_start(c);
      dh_tx_step_now(c, (c % 2 == 0) == (step % 2 == 0) ? 20 : -20);
    }
    wait_cycles((int)path_cycles_for(&plans[0], AGC_STEP_SYMBOLS * (1 + 1500e-6)));
    for (int c = 0; c < PLAN_COUNT; c++) {
      if (!((locked >> c) & 1)) continue;
      int up = (c % 2 == 0) == (step % 2 == 0);
      path_meter_t *m = &path_meter[c];
      unsigned flagged = path_uncorrectable(c) - before[c];
      printf("channel %d (%d-QAM, %s): 20 dB step %s, %ld symbol errors in %ld matched symbols after it (%ld not "
             "matched), %ld decisions held with %ld errors among them, MER %.2f dB over %ld unheld, %u uncorrectable "
             "packets\n",
             c, 1 << dh_qam_bits(plans[c >> 2].order), (c >> 1) & 1 ? "decision feedback" : "linear",
             up ? "up" : "down", m->errors, m->symbols, m->unmatched, m->held, m->held_errors, path_meter_mer(c),
             m->measured, flagged);
      printf("channel %d: decisions after the step numbered from 0, errors from %ld to %ld, last held %ld\n", c,
             m->first_error, m->last_error, m->last_held);
      SW_CHECK(flagged <= AGC_STEP_FLAGGED_MAX, "channel %d: %u uncorrectable packets after a step %s, more than %d",
               c, flagged, up ? "up" : "down", AGC_STEP_FLAGGED_MAX);
      path_check_events(c, up ? "after a step up" : "after a step down");
      steps[up]++;
      if (flagged > worst_flagged[up]) worst_flagged[up] = flagged;
      if (m->errors > worst_errors[up]) worst_errors[up] = m->errors;
    }
  }
  printf("worst of %d steps up: %ld uncorrectable packets, %ld symbol errors; worst of %d steps down: %ld and %ld\n",
         steps[1], worst_flagged[1], worst_errors[1], steps[0], worst_flagged[0], worst_errors[0]);
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((locked >> c) & 1) path_seq_counters(c);
}

/* ECHOES */
/* Delays are input samples at 16 Msps, 2.31 per symbol at 6.92 MBaud. The
   main path is 6 samples late. The in-span profile has a -20 dB echo 4
   samples ahead of it and post-echoes of -15 dB at 4 and -25 dB at 9
   samples. The long profile adds a -15 dB post-echo at 14 samples
   (6 symbols), inside the 7.5 symbols that the feed-forward taps reach
   behind the centre tap. The far profile adds instead a -25 dB post-echo at
   19 samples (8.2 symbols), beyond the feed-forward taps and within the
   eighth feedback tap, so only decision feedback cancels it. */
enum { ECHO_IN_SPAN, ECHO_LONG, ECHO_FAR, ECHO_PROFILES };

static const char *echo_profile_names[ECHO_PROFILES] = {"in-span", "long", "far"};

typedef struct {
  int order;
  int dfe;
  int profile;
  int fallback; /* a noise burst forces constant modulus after the first measurement */
} echo_case_t;

/* 256-QAM on every profile, then 64- and 32-QAM on the in-span and the far
   profile */
static const echo_case_t echo_cases[2][PLAN_COUNT] = {
    {{DH_QAM256, 0, ECHO_IN_SPAN, 0},
     {DH_QAM256, 1, ECHO_IN_SPAN, 0},
     {DH_QAM256, 0, ECHO_LONG, 0},
     {DH_QAM256, 1, ECHO_LONG, 0},
     {DH_QAM256, 0, ECHO_FAR, 0},
     {DH_QAM256, 1, ECHO_FAR, 0},
     {DH_QAM256, 1, ECHO_LONG, 1},
     {DH_QAM256, 1, ECHO_FAR, 1}},
    {{DH_QAM64, 0, ECHO_IN_SPAN, 0},
     {DH_QAM64, 1, ECHO_IN_SPAN, 0},
     {DH_QAM64, 0, ECHO_FAR, 0},
     {DH_QAM64, 1, ECHO_FAR, 1},
     {DH_QAM32, 0, ECHO_IN_SPAN, 0},
     {DH_QAM32, 1, ECHO_IN_SPAN, 0},
     {DH_QAM32, 0, ECHO_FAR, 0},
     {DH_QAM32, 1, ECHO_FAR, 1}},
};
static int echo_set;
static int echo_order = -1; /* every case at this order when zero or more */
static const char *echo_order_names[] = {"16", "32", "64", "128", "256", "1024"};

/* MER that the equalizer note states, per profile, linear then decision
   feedback, at every order. The note gives the linear mode no figure for the
   long and the far profile, whose MER is then only printed. */
#define ECHO_NO_FIGURE (-1.0)
static const double echo_mer_min[ECHO_PROFILES][2] = {{30, 30}, {ECHO_NO_FIGURE, 30}, {ECHO_NO_FIGURE, 30}};

#define ECHO_LOCK_SYMBOLS 50000
#define ECHO_TS_SYMBOLS 50000 /* from the start to LOCK.TS, the requirements' lock time */
#define ECHO_MER_SYMBOLS 8000
#define ECHO_BURST_ES_N0 12  /* dB, far below the EQ_DD exit of 256-QAM */
#define ECHO_BURST_SYMBOLS 1000
#define ECHO_RETURN_SYMBOLS 12000 /* below the reset frame timeout, so a restart cannot stand in */

static void echo_profile(dh_tx_cfg_t *cfg, int profile) {
  cfg->echo_main = 6;
  cfg->echo_count = 3;
  cfg->echo_delay[0] = 2;
  cfg->echo_re[0] = 0.07;
  cfg->echo_im[0] = -0.07;
  cfg->echo_delay[1] = 10;
  cfg->echo_re[1] = -0.12;
  cfg->echo_im[1] = 0.12;
  cfg->echo_delay[2] = 15;
  cfg->echo_re[2] = 0.04;
  cfg->echo_im[2] = 0.04;
  if (profile == ECHO_LONG) {
    cfg->echo_count = 4;
    cfg->echo_delay[3] = 20;
    cfg->echo_re[3] = 0.0;
    cfg->echo_im[3] = -0.178;
  } else if (profile == ECHO_FAR) {
    cfg->echo_count = 4;
    cfg->echo_delay[3] = 25;
    cfg->echo_re[3] = -0.0398;
    cfg->echo_im[3] = 0.0398;
  }
}

static void echo_check_mer(int chan, const char *when) {
  const echo_case_t *e = &echo_cases[echo_set][chan];
  double floor = echo_mer_min[e->profile][e->dfe];
  printf("channel %d: %s-QAM, %s, %s profile%s\n", chan, echo_order_names[echo_order >= 0 ? echo_order : e->order], e->dfe ? "decision feedback" : "linear",
         echo_profile_names[e->profile], e->fallback ? ", noise burst" : "");
  path_report_meter(chan, when);
  if (floor == ECHO_NO_FIGURE) {
    printf("channel %d %s: no MER figure in the equalizer note for this case, MER printed only\n", chan, when);
    return;
  }
  SW_CHECK(path_meter_mer(chan) >= floor, "channel %d %s: MER %.2f dB below %.1f dB", chan, when,
           path_meter_mer(chan), floor);
}

/* A set of cases, each channel at its case's order, or at one order for all
   when order is zero or more */
static void test_echo(long cycles, int set, int order, int seed) {
  plan_t plan = {DH_QAM256, 1, 6.92e6, 0, 500, 0.02, 6, 0, 0, 0};
  dh_tx_cfg_t cfg;
  int bursts = 0;
  (void)cycles;
  echo_set = set;
  echo_order = order;
  tb_sink_config(PATH_SINK_READY, 0);
  for (int c = 0; c < PLAN_COUNT; c++) {
    plan.order = order >= 0 ? order : echo_cases[set][c].order;
    path_tx_config(&plan, 3500 + (uint64_t)c + 100 * (uint64_t)set + 10000 * (uint64_t)(seed - 1), &cfg);
    path_draw_phases(&cfg);
    echo_profile(&cfg, echo_cases[set][c].profile);
    path_seq_start(c, &plan, &cfg, echo_cases[set][c].dfe);
    bursts |= echo_cases[set][c].fallback << c;
  }
  int locked = path_wait_lock(0xFF, path_cycles_for(&plan, ECHO_LOCK_SYMBOLS));
  for (int c = 0; c < PLAN_COUNT; c++)
    SW_CHECK((locked >> c) & 1, "channel %d: no LOCK.TS within %d symbols", c, ECHO_LOCK_SYMBOLS);
  if (!locked) return;
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((locked >> c) & 1)
      SW_CHECK(path_symbols(c, path_locked[c] - path_enabled[c]) <= ECHO_TS_SYMBOLS,
               "channel %d: LOCK.TS after %.0f symbols, beyond %d", c, path_symbols(c, path_locked[c] - path_enabled[c]),
               ECHO_TS_SYMBOLS);
  SW_CHECK(path_wait_symbols(locked, ECHO_MER_SYMBOLS, path_cycles_for(&plan, 1.2 * ECHO_MER_SYMBOLS)),
           "too few symbols matched after lock");
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((locked >> c) & 1) echo_check_mer(c, "after lock");

  /* Fallback. A burst of noise drives the decision error past EXIT_LMS and
     frame sync out of lock, so the channel must fall back to constant
     modulus and then find LMS, its feedback taps and LOCK.TS again on the
     same echoes, without a restart. Every burst channel is read to the end
     of the window, and the STATUS bits of each read are cleared and kept.
     The return is the first read of the last span of reads that show
     LOCK.EQ_DD and LOCK.TS, with EQ_DD_FALL seen and no fall of either
     since the span began, and that span must reach the window's end. */
  bursts &= locked;
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((bursts >> c) & 1) {
      path_clear_status(c);
      tb_allow_loss(c);
      dh_tx_noise_now(c, ECHO_BURST_ES_N0);
    }
  wait_cycles((int)path_cycles_for(&plan, ECHO_BURST_SYMBOLS));
  int burst_end = tb_cycle(), back = 0, back_at[PLAN_COUNT], returns[PLAN_COUNT];
  unsigned both = DH_LOCK_EQ_DD_MASK | DH_LOCK_TS_MASK;
  unsigned both_falls = DH_STATUS_EQ_DD_FALL_MASK | DH_STATUS_TS_LOCK_FALL_MASK;
  unsigned last[PLAN_COUNT], seen[PLAN_COUNT];
  for (int c = 0; c < PLAN_COUNT; c++) {
    back_at[c] = -1;
    returns[c] = 0;
    last[c] = ~0u;
    seen[c] = 0;
    if ((bursts >> c) & 1) dh_tx_noise_now(c, 0);
  }
  for (long waited = 0; waited < path_cycles_for(&plan, ECHO_RETURN_SYMBOLS); waited += PATH_POLL) {
    wait_cycles(PATH_POLL);
    for (int c = 0; c < PLAN_COUNT; c++) {
      if (!((bursts >> c) & 1)) continue;
      unsigned status = reg_read(DH_CH_STATUS(c)), lock = reg_read(DH_CH_LOCK(c));
      if (status) reg_write(DH_CH_STATUS(c), status);
      path_status_seen[c] |= status;
      seen[c] |= status;
      if (lock != last[c])
        printf("channel %d: LOCK 0x%03x %.0f symbols after the burst\n", c, lock,
               path_symbols(c, tb_cycle() - burst_end));
      last[c] = lock;
      if (status & both_falls) back_at[c] = -1;
      if ((lock & both) != both || !(seen[c] & DH_STATUS_EQ_DD_FALL_MASK)) {
        back_at[c] = -1;
      } else if (back_at[c] < 0) {
        back_at[c] = tb_cycle();
        returns[c]++;
        path_meter_start(c);
      }
    }
  }
  for (int c = 0; c < PLAN_COUNT; c++) {
    if (!((bursts >> c) & 1)) continue;
    unsigned lock = last[c], status = seen[c];
    if (back_at[c] >= 0) back |= 1 << c;
    printf("channel %d after the burst: STATUS 0x%08x, LOCK 0x%03x, ", c, status, lock);
    if (back_at[c] >= 0)
      printf("LOCK.EQ_DD and LOCK.TS again %.0f symbols after the burst, in span %d of both\n",
             path_symbols(c, back_at[c] - burst_end), returns[c]);
    else
      printf("not back\n");
    SW_CHECK(status & DH_STATUS_EQ_DD_FALL_MASK, "channel %d: the burst did not make EQ_DD fall", c);
    SW_CHECK(!(status & DH_STATUS_AUTO_RESTART_MASK), "channel %d: restarted after the burst", c);
    SW_CHECK(!(status & (DH_STATUS_CARRIER_LOCK_FALL_MASK | DH_STATUS_CARRIER_LOCK_RISE_MASK)),
             "channel %d: carrier lock event in STATUS 0x%08x after the burst", c, status);
    SW_CHECK((back >> c) & 1, "channel %d: no LOCK.EQ_DD and LOCK.TS within %d symbols of the burst, LOCK 0x%03x", c,
             ECHO_RETURN_SYMBOLS, lock);
  }
  if (back) {
    SW_CHECK(path_wait_symbols(back, ECHO_MER_SYMBOLS, path_cycles_for(&plan, 1.2 * ECHO_MER_SYMBOLS)),
             "too few symbols matched after the return");
    for (int c = 0; c < PLAN_COUNT; c++)
      if ((back >> c) & 1) echo_check_mer(c, "after the fallback");
  }
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((locked >> c) & 1) path_seq_counters(c);
}

/* SYMBOL ERROR RATE WITH THE LOOPS CLOSED */
/* Eight channels of one order, half at +500 ppm and +2% carrier offset and
   half at -500 ppm and -2%, acquired by the sequencer from reset at the
   Es/N0 that SciPy gives for an SER of 1e-3 plus 0.5 dB. Once all hold
   LOCK.TS, the noise steps through the points below. At each point the
   decisions of every channel are matched to the transmitted symbols until
   the pooled count holds SER_ERRORS_MIN errors. The Es/N0 at which the
   pooled SER crosses 1e-3, interpolated on log SER between the points
   around it, must lie within 0.5 dB of theory. The release runs count more
   errors per point, on the transmitter seeds of the name's @SEED, and
   ser_judge.py judges the interval of their distance from theory. 256-QAM
   counts twice as many as 64-QAM because its distance lies nearer 0.5 dB. */
#define SER_POINTS 3
#define SER_ERRORS_MIN 250
#define SER_SETTLE 1000          /* symbols after a noise step before counting */
#define SER_POINT_SYMBOLS 75000  /* per channel, the most that one point may take */
#define SER_LOCK_SYMBOLS 60000   /* from the start, the most that acquisition may take */
#define SER_RELEASE_ERRORS_64 1000
#define SER_RELEASE_ERRORS_256 2000
#define SER_RELEASE_SYMBOLS 450000 /* per channel and point in the release runs */

static const double ser_offset[SER_POINTS] = {0.5, 0.0, -0.5}; /* dB from the theoretical Es/N0 of 1e-3 */

/* 1024-QAM may lose 1.0 dB, so its points span that loss and bracket 1e-3
   only where the target is met */
static const double ser_offset_1024[SER_POINTS] = {1.0, 0.5, 0.0};
#define SER_LOSS_DB 0.5
#define SER_LOSS_1024_DB 1.0

/* Pooled symbol errors, matched and unmatched symbols of the locked
   channels. */
static long path_pooled(int locked, long *symbols, long *unmatched) {
  long errors = 0;
  *symbols = *unmatched = 0;
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((locked >> c) & 1) {
      errors += path_meter[c].errors;
      *symbols += path_meter[c].symbols;
      *unmatched += path_meter[c].unmatched;
    }
  return errors;
}

static void test_ser_closed(long cycles, int order, int edge, int seed, long errors_min, long point_symbols) {
  double theory = order == DH_QAM64 ? es_n0_64 : order == DH_QAM1024 ? es_n0_1024 : es_n0_256;
  const char *name = order == DH_QAM64 ? "64" : order == DH_QAM1024 ? "1024" : "256";
  const double *offset = order == DH_QAM1024 ? ser_offset_1024 : ser_offset;
  double loss_limit = order == DH_QAM1024 ? SER_LOSS_1024_DB : SER_LOSS_DB;
  plan_t plan = {order, 1, 6.92e6, 0, 500, 0.02, 6, 0, 0, 0};
  dh_tx_cfg_t cfg;
  double es[SER_POINTS], ser[SER_POINTS], spread[SER_POINTS];
  (void)cycles;
  SW_CHECK(theory > 0, "no Es/N0 given for the SER run");
  if (theory <= 0) return;
  if (edge) {
    plan.decim = 2;
    plan.baud = 1.8e6;
  }
  plan.es_n0_db = theory + offset[0];
  tb_sink_config(PATH_SINK_READY, 0);
  for (int c = 0; c < PLAN_COUNT; c++) {
    plan_t p = plan;
    if (c % 2) {
      p.clock_ppm = -p.clock_ppm;
      p.carrier_fraction = -p.carrier_fraction;
    }
    path_tx_config(&p, 3600 + (uint64_t)c + 100 * (uint64_t)edge + 1000 * (uint64_t)order + 100000 * (uint64_t)(seed - 1),
                   &cfg);
    path_draw_phases(&cfg);
    if (edge) {
      /* the next 8 MHz slot at the band edge and a 1.8 MBaud signal beside
         the wanted one inside the slot, through the channelizer's filter */
      cfg.filter_slot = 1;
      cfg.neighbour_count = 2;
      cfg.neighbour_hz[0] = 8e6;
      cfg.neighbour_rate[0] = 6.92e6;
      cfg.neighbour_db[0] = 6;
      cfg.neighbour_hz[1] = (c % 2 ? 1 : -1) * 2.9e6;
      cfg.neighbour_rate[1] = 1.8e6;
      cfg.neighbour_db[1] = 0;
    }
    path_seq_start(c, &p, &cfg, 0);
  }
  int locked = path_wait_lock(0xFF, path_cycles_for(&plan, SER_LOCK_SYMBOLS));
  SW_CHECK(locked == 0xFF, "not every channel reached LOCK.TS within %d symbols", SER_LOCK_SYMBOLS);
  if (!locked) return;

  for (int k = 0; k < SER_POINTS; k++) {
    es[k] = theory + offset[k];
    for (int c = 0; c < PLAN_COUNT; c++)
      if ((locked >> c) & 1) dh_tx_noise_now(c, es[k]);
    wait_cycles((int)path_cycles_for(&plan, SER_SETTLE));
    for (int c = 0; c < PLAN_COUNT; c++) {
      path_clear_status(c);
      path_meter_start(c);
    }
    long limit = path_cycles_for(&plan, point_symbols), symbols, unmatched, errors;
    for (long waited = 0; (errors = path_pooled(locked, &symbols, &unmatched)) < errors_min && waited < limit;
         waited += PATH_POLL)
      wait_cycles(PATH_POLL);
    ser[k] = symbols ? (double)errors / symbols : 1.0;
    spread[k] = errors > 0 ? 1.96 / sqrt((double)errors) : 1.0; /* relative 95% half-width of a Poisson count */
    char when[64];
    snprintf(when, sizeof when, "at Es/N0 %.2f dB", es[k]);
    for (int c = 0; c < PLAN_COUNT; c++)
      if ((locked >> c) & 1) {
        path_report_meter(c, when);
        path_check_events(c, when);
      }
    printf("%s-QAM at Es/N0 %.2f dB (theory for 1e-3 %+.1f dB): %ld symbol errors in %ld symbols over %d channels, "
           "SER %.3e\n",
           name, es[k], offset[k], errors, symbols, __builtin_popcount((unsigned)locked), ser[k]);
    SW_CHECK(errors >= errors_min, "%s-QAM at %.2f dB: %ld symbol errors, fewer than %ld", name, es[k], errors,
             errors_min);
    SW_CHECK(unmatched == 0, "%s-QAM at %.2f dB: %ld decisions not matched to the transmitter, so errors may be missed",
             name, es[k], unmatched);
  }

  /* Es/N0 of 1e-3 on log SER, between the two points around it, or from the
     nearest two when none brackets it. The points run down in Es/N0. */
  int k = 0;
  while (k + 2 < SER_POINTS && ser[k + 1] < 1e-3) k++;
  int bracketed = ser[k] <= 1e-3 && ser[k + 1] >= 1e-3;
  double crossing = NAN, low = NAN, high = NAN;
  if (ser[k] > 0 && ser[k + 1] > 0 && ser[k] != ser[k + 1]) {
    double slope = (es[k + 1] - es[k]) / (log(ser[k + 1]) - log(ser[k]));
    crossing = es[k] + (log(1e-3) - log(ser[k])) * slope;
    /* both points at the same end of their 95% intervals, the widest case */
    low = es[k] + (log(1e-3) - log(ser[k] * (1 - spread[k]))) * slope;
    high = es[k] + (log(1e-3) - log(ser[k] * (1 + spread[k]))) * slope;
  }
  printf("%s-QAM: SER 1e-3 at Es/N0 %.2f dB (%s between %.2f and %.2f dB), theory %.2f dB, %+.2f dB from theory, "
         "%+.2f to %+.2f dB with both points at the ends of their 95%% intervals\n",
         name, crossing, bracketed ? "interpolated" : "extrapolated", es[k], es[k + 1], theory, crossing - theory,
         fmin(low, high) - theory, fmax(low, high) - theory);
  SW_CHECK(!isnan(crossing) && fabs(crossing - theory) <= loss_limit, "%s-QAM: SER 1e-3 at %.2f dB, theory %.2f dB",
           name, crossing, theory);
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((locked >> c) & 1) path_seq_counters(c);
}

/* DRIFT */
/* 256-QAM at 6.92 MBaud on channels 0 to 3 from -4,000 ppm and a carrier
   offset of +5% of the symbol rate. Once all four hold LOCK.TS the clock
   ramps to +4,000 ppm and the carrier to -5% over 4,000,000 cycles
   (10.4 ms). No lock may fall and no packet may be uncorrectable. */
#define DRIFT_CYCLES 4000000
#define DRIFT_BEFORE 4000 /* symbols after the last lock, for the MER before the ramp */

static void test_drift(long cycles, int seed) {
  plan_t plan = {DH_QAM256, 1, 6.92e6, 0, -4000, 0.05, 6, 0, 0, 0};
  dh_tx_cfg_t cfg;
  int mask = 0xF;
  double seconds = DRIFT_CYCLES / 384e6;
  tb_sink_config(PATH_SINK_READY, 0);
  for (int c = 0; c < 4; c++) {
    path_tx_config(&plan, 3800 + (uint64_t)c + 100 * (uint64_t)(seed - 1), &cfg);
    path_draw_phases(&cfg);
    cfg.clock_limit = 4000;
    path_seq_start(c, &plan, &cfg, 0);
  }
  int locked = path_wait_lock(mask, cycles - DRIFT_CYCLES - path_cycles_for(&plan, DRIFT_BEFORE) - 200000);
  SW_CHECK(locked == mask, "not every channel reached LOCK.TS");
  if (!locked) return;
  wait_cycles((int)path_cycles_for(&plan, DRIFT_BEFORE));
  unsigned before[4];
  for (int c = 0; c < 4; c++) {
    if (!((locked >> c) & 1)) continue;
    path_clear_status(c);
    before[c] = path_uncorrectable(c);
    path_report_meter(c, "from lock to the ramp");
    path_meter_start(c);
    dh_tx_drift_now(c, 8000 / seconds, -0.10 * plan_exact_baud(&plan) / seconds);
  }
  for (int k = 0; k < 4; k++) {
    wait_cycles(DRIFT_CYCLES / 4);
    for (int c = 0; c < 4; c++) {
      if (!((locked >> c) & 1)) continue;
      printf("channel %d: a quarter more of the ramp, ", c);
      path_report_meter(c, "so far");
    }
  }
  wait_cycles(100000);
  for (int c = 0; c < 4; c++) {
    if (!((locked >> c) & 1)) continue;
    unsigned flagged = path_uncorrectable(c) - before[c];
    printf("channel %d: %d packets, %u uncorrectable during the ramp\n", c, tb_packets(c), flagged);
    SW_CHECK(flagged == 0, "channel %d: %u uncorrectable packets during the ramp", c, flagged);
    path_check_events(c, "after the ramp");
    path_seq_counters(c);
  }
}

/* MODE CHANGES UNDER LOAD */
/* Seven channels carry 256-QAM at 6.92 MBaud, +4,000 ppm and 10% carrier
   offset under the sequencer. Once they hold LOCK.TS and have settled, their
   MER is measured over a first window, channel 3 is stopped and started six
   times in new modes, and the MER is measured again over a second window that
   starts at a fixed cycle after the first. No lock event may be raised on the
   seven and none of their packets may be uncorrectable. The control variant
   leaves channel 3 alone. Both variants print the window MER and the decision
   digests of the seven, which dv/scripts/mode_load_compare.py holds against
   each other: a restart leaves the other channels' samples and timing as
   they would be without it, so the digests must be equal and the MER of each
   window within 0.2 dB of the control's. The long variants, with windows of
   200,000 symbols from 600,000 symbols after the last lock, also judge the
   0.2 dB rule from the first window to the second, once the control shows
   that the windows move by at most 0.05 dB on their own. */
#define MODE_HOLD 120000
#define MODE_SETTLE 1100000 /* cycles from the last lock to the first window, 20,000 symbols */
#define MODE_WINDOW 1680000 /* cycles per MER window, 30,000 symbols */
#define MODE_WINDOW_LONG 11100000
#define MODE_SETTLE_LONG 33300000 /* 600,000 symbols, past the AGC's slow gear */
#define MODE_PART 840000 /* cycles per part of a window whose MER is printed */
#define MODE_GAP (6 * MODE_HOLD + 60000)
#define MODE_DRAIN 200 /* cycles for the stopped channel's last decisions to leave */

static const struct {
  plan_t plan;
  int dfe;
} mode_steps[] = {
    {{DH_QAM16, 1, 6.92e6, 0, 0, 0, 6, 0, 0, 0}, 0},  {{DH_QAM32, 1, 6.0e6, 0, 0, 0, 6, 0, 0, 1}, 0},
    {{DH_QAM64, 1, 5.0e6, 0, 0, 0, 6, 0, 0, 0}, 1},   {{DH_QAM128, 1, 4.0e6, 0, 0, 0, 6, 0, 1, 0}, 0},
    {{DH_QAM64, 4, 1.74e6, 0, 0, 0, 6, 0, 0, 0}, 0},  {{DH_QAM256, 1, 6.92e6, 0, 0, 0, 6, 0, 0, 0}, 1},
};

static void mode_window(int mask, long window, double *mer, const char *name) {
  double signal[PLAN_COUNT], error[PLAN_COUNT];
  for (int c = 0; c < PLAN_COUNT; c++) path_meter_start(c);
  for (int part = 0; part < window / MODE_PART; part++) {
    for (int c = 0; c < PLAN_COUNT; c++) {
      signal[c] = path_meter[c].signal;
      error[c] = path_meter[c].error;
    }
    wait_cycles(MODE_PART);
    for (int c = 0; c < PLAN_COUNT; c++)
      if ((mask >> c) & 1)
        printf("channel %d %s, part %d: MER %.2f dB\n", c, name, part,
               10 * log10((path_meter[c].signal - signal[c]) / (path_meter[c].error - error[c])));
  }
  for (int c = 0; c < PLAN_COUNT; c++) {
    mer[c] = path_meter_mer(c);
    if ((mask >> c) & 1) path_report_meter(c, name);
  }
}

/* Decisions of the changing channel from a few before the stop to a few
   after it, with their epochs, so that a trace difference at a mode change
   can be placed against the stop. */
static void mode_stop_log(int chan, long long stop) {
  int count = decisions_logged(chan), shown = 0;
  for (int i = 0; i < count && shown < 16; i++) {
    int epoch, slicer_re, slicer_im, re, im;
    long long edge = decision(chan, i, &epoch, &slicer_re, &slicer_im, &re, &im);
    if (edge > stop + 400) continue;
    printf("channel %d: decision at stop %+lld edges, epoch %d, slicer input (%d, %d), decision (%d, %d)\n", chan,
           edge - stop, epoch, slicer_re, slicer_im, re, im);
    shown++;
  }
}

static void test_mode_load(long cycles, int control, int long_windows) {
  plan_t busy = {DH_QAM256, 1, 6.92e6, 0, 4000, 0.10, 6, 0, 0, 0};
  const int chan = 3, seven = 0xFF & ~(1 << chan);
  double before[PLAN_COUNT], after[PLAN_COUNT];
  unsigned flagged[PLAN_COUNT];
  dh_tx_cfg_t cfg;
  int steps = (int)(sizeof mode_steps / sizeof mode_steps[0]);
  long window = long_windows ? MODE_WINDOW_LONG : MODE_WINDOW;
  long settle = long_windows ? MODE_SETTLE_LONG : MODE_SETTLE;
  tb_sink_config(90, 0);
  for (int c = 0; c < PLAN_COUNT; c++) {
    path_tx_config(&busy, 3900 + (uint64_t)c, &cfg);
    path_draw_phases(&cfg);
    path_seq_start(c, &busy, &cfg, 0);
  }
  int locked = path_wait_lock(seven, cycles - settle - 2 * window - MODE_GAP - 300000);
  SW_CHECK(locked == seven, "not every loaded channel reached LOCK.TS");
  if (!locked) return;
  wait_cycles((int)settle);
  for (int c = 0; c < PLAN_COUNT; c++) {
    reg_write(DH_CH_STATUS(c), DH_STATUS_ALL_MASK);
    flagged[c] = path_uncorrectable(c);
  }
  int first = tb_cycle();
  mode_window(locked, window, before, "first window");

  for (int k = 0; k < steps && !control; k++) {
    const plan_t *p = &mode_steps[k].plan;
    int write, addr, err, waits;
    log_decisions(1 << chan);
    wait_cycles(100);
    tb_source_stop(chan);
    reg_write(DH_CH_CTRL(chan), 0);
    long long stop = last_access(&write, &addr, &err, &waits);
    /* The model's transmitter and demapper share the channel's table, so the
       next transmitter is set up only once the decisions in flight at the
       stop have been demapped on the old one. */
    wait_cycles(MODE_DRAIN);
    dh_rx_retune(chan, p->order);
    tb_restart_stream(chan);
    dh_rx_flush(chan);
    path_tx_config(p, 4000 + (uint64_t)k, &cfg);
    path_draw_phases(&cfg);
    path_seq_start(chan, p, &cfg, mode_steps[k].dfe);
    printf("channel %d: mode %d stopped at edge %lld and started at cycle %d, order %d, %.2f MBaud, D = %d, "
           "inverted %d, loaded %d, DFE %d\n",
           chan, k, stop, tb_cycle(), p->order, p->baud / 1e6, p->decim, p->invert, p->loaded, mode_steps[k].dfe);
    mode_stop_log(chan, stop);
    log_decisions(0);
    wait_cycles(MODE_HOLD);
  }

  wait_cycles((int)(first + window + MODE_GAP - tb_cycle()));
  mode_window(locked, window, after, "second window");
  for (int c = 0; c < PLAN_COUNT; c++) {
    if (!((locked >> c) & 1)) continue;
    unsigned uncorrectable = path_uncorrectable(c) - flagged[c];
    printf("channel %d: MER moved by %+.2f dB from the first window to the second, %u uncorrectable packets\n", c,
           after[c] - before[c], uncorrectable);
    SW_CHECK(uncorrectable == 0, "channel %d: %u uncorrectable packets", c, uncorrectable);
    path_check_events(c, control ? "after the second window" : "after the mode changes");
  }
  for (int c = 0; c < PLAN_COUNT; c++) {
    if (!((seven >> c) & 1)) continue;
    for (int step = 1;; step++) {
      unsigned long long hash;
      long long count = decision_digest(c, step, &hash);
      if (!hash) {
        printf("digest: channel %d, %lld decisions in all\n", c, count);
        break;
      }
      printf("digest: channel %d decision %d: %016llx\n", c, step * 8192, hash);
    }
  }
  for (int c = 0; c < PLAN_COUNT; c++)
    if ((locked >> c) & 1) path_check_counters(c);
}

/* ENDS OF THE RATIO RANGE */
/* 256-QAM at 1.74 MBaud with D = 4 on channels 0 and 1, and at 6.92 MBaud
   with D = 1 on channels 2 and 3, all at +4,000 ppm and 10% carrier offset
   from reset. Each must hold LOCK.TS within 50,000 symbols and reach the
   38 dB MER target over 4,000 symbols after it. */
static void test_ratio_ends(long cycles) {
  plan_t slow = {DH_QAM256, 4, 1.74e6, 0, 4000, 0.10, 6, 0, 0, 0};
  plan_t fast = {DH_QAM256, 1, 6.92e6, 0, 4000, 0.10, 6, 0, 0, 0};
  dh_tx_cfg_t cfg;
  int mask = 0xF;
  tb_sink_config(PATH_SINK_READY, 0);
  for (int c = 0; c < 4; c++) {
    const plan_t *p = c < 2 ? &slow : &fast;
    path_tx_config(p, 4100 + (uint64_t)c, &cfg);
    path_draw_phases(&cfg);
    path_seq_start(c, p, &cfg, 0);
  }
  int locked = path_wait_lock(mask, cycles - 1000000);
  SW_CHECK(locked == mask, "not every channel reached LOCK.TS");
  SW_CHECK(path_wait_symbols(locked, 4000, 1000000), "too few symbols matched after lock");
  for (int c = 0; c < 4; c++) {
    if (!((locked >> c) & 1)) continue;
    double symbols = path_locked[c] < 0 ? -1 : path_symbols(c, path_locked[c] - path_enabled[c]);
    path_report_meter(c, "after lock");
    SW_CHECK(symbols >= 0 && symbols <= 50000, "channel %d: LOCK.TS after %.0f symbols", c, symbols);
    SW_CHECK(path_meter_mer(c) >= 38, "channel %d: MER %.1f dB below 38 dB", c, path_meter_mer(c));
    path_seq_counters(c);
  }
}

/* RESTART WITHIN A SLOT */
/* Channel 2 is restarted SLOT_RESTARTS times, each pulse SLOT_STEP cycles
   later in the frame than the last, so the pulses cover every cycle of the
   frame and every phase of a beat. The pulses that fall in the channel's
   slot at a stage meet old-epoch samples of the channel at that stage's
   input, which the testbench's restart probe checks at every stage. The
   control run makes no restart. Both runs write every value of the other
   channels at every probe point to path_dump.txt, and the sink writes every
   packet, for the make target to compare. */
#define SLOT_RESTARTS 77
#define SLOT_STEP 5 /* 77 x 5 cycles cover the frame of 384 */
#define SLOT_SPACING 3000
#define SLOT_PACKETS 3

static void test_restart_slot(long cycles, int control) {
  const int subject = 2;
  plan_t plans[PLAN_COUNT];
  dh_tx_cfg_t cfg;
  (void)cycles;
  memcpy(plans, mixed_plans, sizeof plans);
  need_alignment = 1;
  tb_sink_config(80, 0);
  path_subject = subject;
  path_dump_skip = subject;
  path_dump = fopen("path_dump.txt", "w");
  SW_CHECK(path_dump != NULL, "cannot write path_dump.txt");
  for (int c = 0; c < PLAN_COUNT; c++) channel_start(c, &plans[c], 3500 + (uint64_t)c, 0, 0);
  wait_cycles(30000);

  /* The pulse lands a fixed time after the write starts, which the first
     restart measures. The control run waits as long. */
  path_tx_config(&plans[subject], 3600, &cfg);
  int start = tb_cycle();
  if (!control) {
    path_restart(subject, &plans[subject], &cfg, 0);
    path_write_latency = path_last_pulse - start;
  } else {
    path_write_latency = 0;
  }
  wait_cycles(SLOT_SPACING);
  for (int k = 0; k < SLOT_RESTARTS; k++) {
    int target = SLOT_STEP * k + 48 * subject;
    wait_cycles(((target - (tb_cycle() + path_write_latency)) % 384 + 384) % 384);
    if (!control) path_restart(subject, &plans[subject], &cfg, 0);
    wait_cycles(SLOT_SPACING);
  }

  for (int c = 0; c < PLAN_COUNT; c++) plans[c].packets = c == subject ? -1 : SLOT_PACKETS;
  SW_CHECK(wait_for_packets(0xFF & ~(1u << subject), plans, 1500000), "not every other channel delivered its packets");
  fclose(path_dump);
  path_dump = NULL;
}

/* TEST LIST */
/* Returns 1 when the test name is one of this file's. */
static int path_dispatch(const char *test, long cycles) {
  if (!strcmp(test, "stale_sample"))
    test_stale(cycles, STALE_OPEN);
  else if (!strcmp(test, "stale_post"))
    test_stale(cycles, STALE_CLOSED);
  else if (!strcmp(test, "stale_lock"))
    test_stale(cycles, STALE_SEQUENCER);
  else if (!strcmp(test, "stale_lms"))
    test_stale(cycles, STALE_LMS);
  else if (!strcmp(test, "neighbour"))
    test_neighbour(cycles);
  else if (!strcmp(test, "agc_step"))
    test_agc_step(cycles, 3400, DH_QAM16, DH_QAM256);
  else if (!strcmp(test, "agc_step_2"))
    test_agc_step(cycles, 3450, DH_QAM16, DH_QAM256);
  else if (!strcmp(test, "agc_step_3"))
    test_agc_step(cycles, 3600, DH_QAM16, DH_QAM256);
  else if (!strcmp(test, "agc_step_4"))
    test_agc_step(cycles, 3650, DH_QAM16, DH_QAM256);
  else if (!strncmp(test, "echo", 4) && (test[4] == '\0' || test[4] == '@'))
    test_echo(cycles, 0, -1, test[4] == '@' ? atoi(test + 5) : 1);
  else if (!strncmp(test, "echo_orders", 11) && (test[11] == '\0' || test[11] == '@'))
    test_echo(cycles, 1, -1, test[11] == '@' ? atoi(test + 12) : 1);
  else if (!strcmp(test, "ser_closed_64"))
    test_ser_closed(cycles, DH_QAM64, 0, 1, SER_ERRORS_MIN, SER_POINT_SYMBOLS);
  else if (!strcmp(test, "ser_closed_256"))
    test_ser_closed(cycles, DH_QAM256, 0, 1, SER_ERRORS_MIN, SER_POINT_SYMBOLS);
  else if (!strcmp(test, "ser_edge_64"))
    test_ser_closed(cycles, DH_QAM64, 1, 1, SER_ERRORS_MIN, SER_POINT_SYMBOLS);
  else if (!strcmp(test, "ser_edge_256"))
    test_ser_closed(cycles, DH_QAM256, 1, 1, SER_ERRORS_MIN, SER_POINT_SYMBOLS);
  else if (!strncmp(test, "ser_release_", 12)) {
    const char *at = strchr(test, '@');
    int order = atoi(test + 12), seed = at ? atoi(at + 1) : 1;
    SW_CHECK((order == 64 || order == 256) && seed >= 1, "test %s: no such order or seed", test);
    if ((order == 64 || order == 256) && seed >= 1)
      test_ser_closed(cycles, order == 64 ? DH_QAM64 : DH_QAM256, 0, seed,
                      order == 64 ? SER_RELEASE_ERRORS_64 : SER_RELEASE_ERRORS_256, SER_RELEASE_SYMBOLS);
  }
  else if (!strncmp(test, "drift", 5) && (test[5] == 0 || test[5] == '@')) {
    int seed = test[5] == '@' ? atoi(test + 6) : 1;
    SW_CHECK(seed >= 1, "test %s: no such seed", test);
    if (seed >= 1) test_drift(cycles, seed);
  }
  else if (!strncmp(test, "mode_load", 9))
    test_mode_load(cycles, strstr(test, "control") != NULL, strstr(test, "long") != NULL);
  else if (!strcmp(test, "ratio_ends"))
    test_ratio_ends(cycles);
  else if (!strncmp(test, "restart_slot", 12))
    test_restart_slot(cycles, strstr(test, "control") != NULL);
  else
    return 0;
  return 1;
}
