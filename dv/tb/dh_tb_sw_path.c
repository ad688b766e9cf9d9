/* SIGNAL-PATH PROBE */
/* The probe reports every sample token of the chain (scheduler to matched
   filter, after each stage and ahead of the next stage's epoch gate), every
   decision and every restart pulse. Points are numbered in chain order. */
enum { PATH_SCHED, PATH_DECIM, PATH_AGC, PATH_INTERP, PATH_DEROT, PATH_MF, PATH_DEC, PATH_POINTS };

static const char *path_point_names[PATH_POINTS] = {"scheduler", "decimator", "AGC", "interpolator", "derotator",
                                                    "matched filter", "decision"};

#define PATH_KEEP 2048    /* values kept per point of a reference channel */
#define PATH_RESTARTS 64  /* restarts followed per run */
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
  int timing_in_flight;     /* an on-time token close enough that its post is still on its way */
  long compared[PATH_POINTS], differ[PATH_POINTS];
  int first_differ[PATH_POINTS];
} path_restart_t;

static int path_subject = -1, path_twin = -1; /* the restarted channel and its cold-started twin */
static int path_armed;                        /* restarts of the subject are followed */
static path_restart_t path_restarts[PATH_RESTARTS];
static int path_restart_count;

/* DECISION METER */
/* Decisions are matched to the transmitted symbols once an offset and a
   quadrant rotation are found that explain a window of them. A window with
   too many errors drops the match, and the search starts again. */
#define PATH_HISTORY 1024
#define PATH_SEARCH_WINDOW 64
#define PATH_SEARCH_LOW (-400)
#define PATH_SEARCH_HIGH 600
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
  double signal, error;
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

static void meter_search(int chan) {
  path_meter_t *m = &path_meter[chan];
  long last = m->decisions - 1;
  int best = -1;
  for (long offset = PATH_SEARCH_LOW; offset <= PATH_SEARCH_HIGH; offset++)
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

static void meter_decision(int chan, int epoch, int in_re, int in_im, int re, int im) {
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
  m->signal += dr * dr + di * di;
  m->error += er * er + ei * ei;
  m->measured++;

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
  m->window_count++;
  m->window_errors += wrong;
  if (m->window_count == PATH_CHECK_WINDOW) {
    if (m->window_errors > PATH_CHECK_WINDOW / 4) m->aligned = 0;
    m->window_count = m->window_errors = 0;
  }
}

static void path_meter_start(int chan) {
  path_meter_t *m = &path_meter[chan];
  m->symbols = m->errors = m->unmatched = m->measured = 0;
  m->signal = m->error = 0;
}

static double path_meter_mer(int chan) {
  path_meter_t *m = &path_meter[chan];
  return m->error > 0 ? 10 * log10(m->signal / m->error) : 99.0;
}

/* PROBE ENTRY POINTS */
void dh_path_restart(int chan, int cycle) {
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
    if (epoch == r->old_epoch && cycle >= r->cycle) r->stale[point]++;
  }
  if (epoch != rec->epoch[point]) {
    rec->epoch[point] = epoch;
    rec->count[point] = 0;
  }
  path_value_t value = {re, im, flag};
  if (chan == path_subject) path_compare(point, epoch, rec->count[point], &value);
  if (rec->count[point] < PATH_KEEP) rec->value[point][rec->count[point]] = value;
  rec->count[point]++;
}

void dh_path_token(int stage, int chan, int epoch, int data_valid, int strobe, int re, int im, int cycle) {
  if (chan < 0 || chan >= PLAN_COUNT || !data_valid) return;
  if (stage == PATH_MF && strobe) path_record[chan].last_strobe_cycle = cycle;
  path_value(stage, chan, epoch, re, im, strobe, cycle);
}

void dh_path_decision(int chan, int epoch, int in_re, int in_im, int re, int im, int cycle) {
  if (chan < 0 || chan >= PLAN_COUNT) return;
  path_value(PATH_DEC, chan, epoch, in_re, in_im, (re & 0xFF) | (im & 0xFF) << 8, cycle);
  meter_decision(chan, epoch, in_re, in_im, re, im);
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

/* STALE SAMPLES AND LOOP POSTS */
/* Channel 2 is restarted again and again on the transmitter that channel 6
   was cold-started on. Each restart is aimed at a later phase of the frame,
   8 cycles on from the last, so across the run samples, decisions and
   on-time tokens of the old epoch are still on their way at every stage
   when the pulse comes. After every restart, every value of the new epoch
   at every point of the chain (sample tokens from the scheduler to the
   matched filter, and decisions with their slicer input) must equal the
   twin's value at the same place. With the loops closed, a timing or phase
   error of the old epoch that reached a fresh mailbox would move the
   interpolator or derotator output. */
#define STALE_RESTARTS 48
#define STALE_SPACING 12000
#define STALE_MIN_COMPARED 300

static void test_stale(long cycles, int closed) {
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

  for (int c = 0; c < PLAN_COUNT; c++) {
    if (c == twin || c == subject) {
      path_tx_config(&plan, c == twin ? 3200 : 3100, &cfg);
      if (closed) loopctl_at_start = loops;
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

  /* the pulse lands a fixed time after the write starts, which the first
     restart measures */
  path_tx_config(&plan, 3200, &cfg);
  cfg.stream_of = twin + 1;
  path_armed = 1;
  for (int k = 0; k < STALE_RESTARTS; k++) {
    int start = tb_cycle();
    if (k > 0) {
      int target = 8 * k + 48 * subject;
      int wait = ((target - (start + path_write_latency)) % 384 + 384) % 384;
      wait_cycles(wait);
      start = tb_cycle();
    }
    path_restart(subject, &plan, &cfg, closed);
    if (k == 0) path_write_latency = path_restarts[0].cycle - start;
    wait_cycles(STALE_SPACING);
  }

  /* The restarts above send the twin's packets, which name the twin's
     channel, so the channel ends on a stream of its own. */
  path_armed = 0;
  path_tx_config(&plan, 3300, &cfg);
  path_restart(subject, &plan, &cfg, closed);
  plans[subject].packets = plans[twin].packets = 6;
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
  if (closed) SW_CHECK(timing_restarts > 0, "no restart had a timing post in flight");
  for (int c = 0; c < PLAN_COUNT; c++) check_counters(c);
}

/* TEST LIST */
/* Returns 1 when the test name is one of this file's. */
static int path_dispatch(const char *test, long cycles) {
  if (!strcmp(test, "stale_sample"))
    test_stale(cycles, 0);
  else if (!strcmp(test, "stale_post"))
    test_stale(cycles, 1);
  else
    return 0;
  return 1;
}
