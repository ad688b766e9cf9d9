/* MER REGISTER AGAINST THE SLICER AFTER LOCK */
/* Eight 128-QAM channels at 1.74 MBaud (D = 2) at the corners of +-4,000
   ppm and +-12% acquire from reset. From each channel's first packet the
   run follows PROBE_POSTS register windows. Every post is matched against
   the testbench's sum over the same decisions: the register map makes the
   sum exact, so MER must equal the sum over some run of 2^N unheld
   decisions that ends between the two MER_INFO reads around the post. The
   testbench's figure over the 4,096 decisions after the first packet is
   printed beside the posts, block by block, to show which decisions a
   figure covers. */
#define PROBE_POSTS 8
#define PROBE_BLOCK 1024
#define PROBE_SPAN 4096
#define PROBE_EDGE 2 /* cycles of slack on each side of the candidates */

typedef struct {
  int tracking, done;
  long from; /* decisions_total at the first packet */
  unsigned posts;
  int last_read;
  int compared, matched, skipped;
  double worst_db;
  double register_db[PROBE_POSTS];
  long post_end[PROBE_POSTS]; /* decision index that ends each matched window, -1 unmatched */
  unsigned lock_at_packet;
  int blocks; /* blocks of the span measured, taken while the ring still holds them */
  double block_db[PROBE_SPAN / PROBE_BLOCK];
} probe_mer_t;

static probe_mer_t probe_mer[PLAN_COUNT];

/* Sum of squared errors over the window of unheld decisions ending at
   decision last, -1 when the ring no longer holds it. */
static double probe_window_sum(int chan, long last, int window) {
  acq_probe_t *p = &acq_probe[chan];
  double sum = 0;
  int taken = 0;
  for (long k = last; k >= 0 && taken < window; k--) {
    if (p->decisions_total - k >= ACQ_ERROR_RING) return -1;
    if (p->hold_ring[k % ACQ_ERROR_RING]) continue;
    sum += p->error_ring[k % ACQ_ERROR_RING];
    taken++;
  }
  return taken == window ? sum : -1;
}

/* MER in dB of a sum over count decisions, by the register map's formula. */
static double probe_db(int order, double sum, long count) {
  return sum > 0 ? 10 * log10(acq_mer_reference(order) * 256.0 * count / sum) : 99;
}

static void probe_mer_post(int chan, unsigned info, int read_cycle) {
  probe_mer_t *t = &probe_mer[chan];
  acq_probe_t *p = &acq_probe[chan];
  unsigned value = reg_read(DH_CH_MER(chan));
  int window = 1 << DH_FIELD_GET(info, DH_MER_INFO_LOG2);
  int order = acq_chan[chan].plan->order;
  double reg_db = value ? 10 * log10(acq_mer_reference(order) * window / value) : 99;
  int n = t->compared++;
  long best_end = -1, matched_end = -1;
  double best = 1e30;
  for (long k = p->decisions_total - 1; k >= 0 && p->decisions_total - k < ACQ_ERROR_RING; k--) {
    int cycle = p->cycle_ring[k % ACQ_ERROR_RING];
    if (cycle > read_cycle - 7 + PROBE_EDGE) continue;
    if (cycle <= t->last_read - 7 - PROBE_EDGE) break;
    if (p->hold_ring[k % ACQ_ERROR_RING]) continue;
    double sum = probe_window_sum(chan, k, window);
    if (sum < 0) continue;
    double own = floor(sum / 256);
    if (own > 4294967295.0) own = 4294967295.0;
    if (own == (double)value && matched_end < 0) matched_end = k;
    if (fabs(own - value) < best) {
      best = fabs(own - value);
      best_end = k;
    }
  }
  double own_db = best_end >= 0 ? probe_db(order, probe_window_sum(chan, best_end, window), window) : -1;
  if (matched_end >= 0) t->matched++;
  if (best_end >= 0 && fabs(own_db - reg_db) > t->worst_db) t->worst_db = fabs(own_db - reg_db);
  if (n < PROBE_POSTS) {
    t->register_db[n] = reg_db;
    t->post_end[n] = matched_end >= 0 ? matched_end : best_end;
  }
  printf("channel %d: post %d MER_INFO 0x%06x, register %.2f dB, testbench %.2f dB over the closest window ending "
         "%ld decisions after the first packet, %s\n",
         chan, n, info, reg_db, own_db, best_end - t->from, matched_end >= 0 ? "exact" : "NO EXACT MATCH");
  SW_CHECK(matched_end >= 0, "channel %d: MER 0x%08x (%.2f dB) equals no window of %d unheld decisions ending "
           "between the reads around its post, closest %.2f dB", chan, value, reg_db, window, own_db);
}

static void probe_mer_follow(int chan) {
  probe_mer_t *t = &probe_mer[chan];
  acq_probe_t *p = &acq_probe[chan];
  if (!t->tracking) {
    if (tb_first_packet_cycle(chan) < 0) return;
    t->tracking = 1;
    t->from = p->decisions_total;
    t->posts = DH_FIELD_GET(reg_read(DH_CH_MER_INFO(chan)), DH_MER_INFO_POSTS);
    t->last_read = tb_cycle();
    t->lock_at_packet = reg_read(DH_CH_LOCK(chan));
    acq_mer_begin(chan, 0, PROBE_SPAN);
    return;
  }
  if (!t->blocks && p->decisions_total >= t->from + PROBE_SPAN) {
    int order = acq_chan[chan].plan->order;
    for (int b = 0; b < PROBE_SPAN / PROBE_BLOCK; b++) {
      double sum = 0;
      for (long k = t->from + b * PROBE_BLOCK; k < t->from + (b + 1) * PROBE_BLOCK; k++)
        sum += p->error_ring[k % ACQ_ERROR_RING];
      t->block_db[b] = probe_db(order, sum, PROBE_BLOCK);
    }
    t->blocks = PROBE_SPAN / PROBE_BLOCK;
  }
  if (t->done) return;
  unsigned info = reg_read(DH_CH_MER_INFO(chan));
  int now = tb_cycle();
  unsigned posts = DH_FIELD_GET(info, DH_MER_INFO_POSTS), step = (posts - t->posts) & 0xFF;
  if (step == 1) probe_mer_post(chan, info, now);
  if (step > 1) {
    t->skipped++;
    printf("channel %d: %u posts between two reads, not compared\n", chan, step);
  }
  t->posts = posts;
  t->last_read = now;
  t->done = t->compared >= PROBE_POSTS;
}

static void probe_mer_report(int chan) {
  probe_mer_t *t = &probe_mer[chan];
  acq_probe_t *p = &acq_probe[chan];
  acq_print_events(chan);
  if (!t->tracking) {
    printf("channel %d: no packet, MER not followed\n", chan);
    return;
  }
  double span_db = acq_mer_db(chan);
  printf("channel %d: LOCK 0x%03x at the first packet, slicer MER %.1f dB over the %ld decisions after it (%ld held "
         "in the run), blocks of %d:",
         chan, t->lock_at_packet, span_db, p->mer_count, p->held, PROBE_BLOCK);
  for (int b = 0; b < t->blocks; b++) printf(" %.1f", t->block_db[b]);
  printf("\n");
  for (int n = 0; n < t->compared && n < PROBE_POSTS; n++)
    if (span_db >= 0 && t->register_db[n] - span_db > 3)
      printf("channel %d: post %d (%.1f dB, window ending %ld decisions after the first packet) is %.1f dB above the "
             "slicer figure over the first %d decisions\n",
             chan, n, t->register_db[n], t->post_end[n] - t->from, t->register_db[n] - span_db, PROBE_SPAN);
  printf("PROBE-MER run=%s seed=%d chan=%d span_db=%.1f posts=%d exact=%d skipped=%d worst_db=%.3f held=%ld\n",
         acq_run_name, acq_run_seed, chan, span_db, t->compared, t->matched, t->skipped, t->worst_db, p->held);
  SW_CHECK(t->compared >= PROBE_POSTS, "channel %d: only %d register windows compared after the first packet", chan,
           t->compared);
}

static void test_probe_mer(long cycles) {
  static plan_t plans[PLAN_COUNT];
  uint64_t base = acq_seed_base(6100);
  uint64_t draw = base;
  int end = tb_cycle() + (int)cycles + ACQ_SLACK_CYCLES, tracked = 0;
  tb_sink_config(80, 0);
  memset(probe_mer, 0, sizeof probe_mer);
  for (int c = 0; c < PLAN_COUNT; c++) {
    plan_t plan = {DH_QAM128, 2, 1.74e6, 0, c & 1 ? -4000.0 : 4000.0, c & 2 ? -0.12 : 0.12, 6, 0, 0, 0};
    plans[c] = plan;
    acq_start_gap(&draw);
    acq_start(c, &plans[c], base + (uint64_t)c);
  }
  for (;;) {
    int pending = 0;
    acq_poll();
    for (int c = 0; c < PLAN_COUNT; c++) {
      probe_mer_follow(c);
      pending |= !probe_mer[c].done && (probe_mer[c].tracking || tb_cycle() < acq_deadline(c, acq_chan[c].enabled));
    }
    if (!pending || tb_cycle() + ACQ_POLL_CYCLES > end) break;
    wait_cycles(ACQ_POLL_CYCLES);
  }
  for (int c = 0; c < PLAN_COUNT; c++) {
    probe_mer_report(c);
    tracked += probe_mer[c].tracking;
  }
  SW_CHECK(tracked > 0, "no channel delivered a packet, so no MER window was compared");
}

/* LEVEL DIPS AND THE RS COUNTERS */
/* The eight channels of the AGC-step run at -12 dBFS dip by 20 dB and come
   back, once per dip length: 16 input samples, then 100 and 1,000 symbols,
   PROBE_DIP_SPACING symbols apart. After every dip the RS counters of each
   channel are compared with the model's decoder on the design's bytes
   (register map, Counters), as at the end of every sequencer run, and the
   dip is held to the rule of two level steps. */
#define PROBE_DIPS 3
#define PROBE_DIP_SPACING 12000
#define PROBE_LAG_POLL 20

/* The model counts a packet's corrections as its last byte leaves the
   deinterleaver, and the design once the shared decoder has finished it, so
   a read in between finds the design below the model. For the given number
   of cycles, every change of the model's count is followed by snapshots of
   the channel until the design's CORR_BYTES and CORR_BITS equal it. */
typedef struct {
  uint32_t model_bytes, model_bits;
  int pending, since;
  int packets, below_reads, worst_lag, unsettled;
} probe_lag_t;

static void probe_watch_lag(int mask, long cycles, probe_lag_t *lag) {
  for (int c = 0; c < PLAN_COUNT; c++) {
    dh_rx_counts_t model;
    dh_rx_counts(c, &model);
    memset(&lag[c], 0, sizeof lag[c]);
    lag[c].model_bytes = model.corrected_bytes;
    lag[c].model_bits = model.corrected_bits;
  }
  for (int start = tb_cycle(); tb_cycle() - start < cycles;) {
    wait_cycles(PROBE_LAG_POLL);
    for (int c = 0; c < PLAN_COUNT; c++) {
      if (!((mask >> c) & 1)) continue;
      probe_lag_t *l = &lag[c];
      dh_rx_counts_t model;
      dh_rx_counts(c, &model);
      if (model.corrected_bytes != l->model_bytes || model.corrected_bits != l->model_bits) {
        if (!l->pending) l->since = tb_cycle();
        l->pending = 1;
        l->packets++;
        l->model_bytes = model.corrected_bytes;
        l->model_bits = model.corrected_bits;
      }
      if (!l->pending) continue;
      reg_write(DH_SNAPSHOT, DH_FIELD_PREP(DH_SNAPSHOT_CHANNEL, c));
      unsigned bytes = reg_read(DH_CH_CNT_CORR_BYTES(c)), bits = reg_read(DH_CH_CNT_CORR_BITS(c));
      if (bytes == l->model_bytes && bits == l->model_bits) {
        if (tb_cycle() - l->since > l->worst_lag) l->worst_lag = tb_cycle() - l->since;
        l->pending = 0;
      } else {
        l->below_reads += bytes < l->model_bytes || bits < l->model_bits;
      }
    }
  }
  for (int c = 0; c < PLAN_COUNT; c++) lag[c].unsettled = lag[c].pending;
}

static void test_probe_dip(long cycles, uint64_t seed) {
  static const long dip_cycles[PROBE_DIPS] = {384, 5549, 55491}; /* 16 samples, 100 and 1,000 symbols */
  plan_t plans[2] = {{DH_QAM16, 1, 6.92e6, 0, 1000, 0.02, 6, 0, 0, 0}, {DH_QAM256, 1, 6.92e6, 0, 1000, 0.02, 6, 0, 0, 0}};
  dh_tx_cfg_t cfg;
  (void)cycles;
  SW_CHECK(2 * PROBE_DIPS <= DH_MAX_STEPS, "the transmitter takes %d level steps, the run needs %d", DH_MAX_STEPS,
           2 * PROBE_DIPS);
  tb_sink_config(PATH_SINK_READY, 0);
  for (int c = 0; c < PLAN_COUNT; c++) {
    path_tx_config(&plans[c >> 2], seed + (uint64_t)c, &cfg);
    path_draw_phases(&cfg);
    cfg.level_dbfs = -12;
    path_seq_start(c, &plans[c >> 2], &cfg, (c >> 1) & 1);
  }
  int locked = path_wait_lock(0xFF, path_cycles_for(&plans[0], AGC_STEP_LOCK_SYMBOLS));
  SW_CHECK(locked == 0xFF, "not every channel reached LOCK.TS within %d symbols", AGC_STEP_LOCK_SYMBOLS);
  if (!locked) return;
  for (int c = 0; c < PLAN_COUNT; c++) path_clear_status(c);
  wait_cycles((int)path_cycles_for(&plans[0], AGC_STEP_QUIET));

  for (int dip = 0; dip < PROBE_DIPS; dip++) {
    unsigned before[PLAN_COUNT];
    for (int c = 0; c < PLAN_COUNT; c++) {
      if (!((locked >> c) & 1)) continue;
      path_clear_status(c);
      before[c] = path_uncorrectable(c);
      path_meter_start(c);
    }
    for (int c = 0; c < PLAN_COUNT; c++)
      if ((locked >> c) & 1) dh_tx_step_now(c, -20);
    wait_cycles((int)dip_cycles[dip]);
    for (int c = 0; c < PLAN_COUNT; c++)
      if ((locked >> c) & 1) dh_tx_step_now(c, 20);
    probe_lag_t lag[PLAN_COUNT];
    probe_watch_lag(locked, path_cycles_for(&plans[0], PROBE_DIP_SPACING), lag);
    for (int c = 0; c < PLAN_COUNT; c++) {
      if (!((locked >> c) & 1)) continue;
      path_meter_t *m = &path_meter[c];
      dh_rx_counts_t model;
      dh_rx_counts(c, &model);
      unsigned status = reg_read(DH_CH_STATUS(c)), lock = reg_read(DH_CH_LOCK(c));
      unsigned flagged = path_uncorrectable(c) - before[c], lost = reg_read(DH_CH_CNT_DEINT_LOST(c));
      printf("channel %d (%s-QAM, %s): dip of %ld cycles, %ld symbol errors in %ld matched, %ld held, %u "
             "uncorrectable packets, STATUS 0x%08x, LOCK 0x%03x, CNT_DEINT_LOST %u (model %u, %u sync losses)\n",
             c, c >> 2 ? "256" : "16", (c >> 1) & 1 ? "decision feedback" : "linear", dip_cycles[dip], m->errors,
             m->symbols, m->held, flagged, status, lock, lost, model.deint_lost, model.sync_losses);
      printf("PROBE-LAG chan=%d dip_cycles=%ld packets_with_corrections=%d reads_below_model=%d worst_lag_cycles=%d "
             "unsettled=%d\n",
             c, dip_cycles[dip], lag[c].packets, lag[c].below_reads, lag[c].worst_lag, lag[c].unsettled);
      path_seq_counters(c);

      /* a dip is two 20 dB steps, each allowed AGC_STEP_FLAGGED_MAX packets and no lock event */
      SW_CHECK(flagged <= 2 * AGC_STEP_FLAGGED_MAX, "channel %d: %u uncorrectable packets after a dip of %ld cycles",
               c, flagged, dip_cycles[dip]);
      SW_CHECK(!(status & PATH_LOCK_EVENTS), "channel %d: lock events in STATUS 0x%08x after a dip of %ld cycles", c,
               status & PATH_LOCK_EVENTS, dip_cycles[dip]);
    }
  }
}

/* MER WINDOW AT AN EQUALIZER MODE CHANGE */
/* A window never spans a change of equalizer mode (register map, MER), so
   after any change of LOOPCTL.EQ_MODE with OVERRIDE set the next post must
   close a window of 2^N decisions that starts at the change, give or take
   the guard and the few decisions around the change. Each channel runs one
   change in the middle of a window with the loops open: channels 0 and 1
   change between HOLD and constant modulus, 2 to 5 between LMS and another
   mode, and channel 6 writes HOLD as 3, which acts as 0 and is no change.
   Channel 7 writes nothing. The last two must post within the old window.
   The decisions are counted by the testbench between the write and the
   read that first shows the post. */
#define PROBE_MODE_LOG2 10
#define PROBE_MODE_SLACK 24 /* decisions on either side of the change, the guard and one poll */
#define PROBE_MODE_POLL 200

static void test_probe_mer_mode(long cycles) {
  static const int from_mode[PLAN_COUNT] = {1, 0, 1, 2, 0, 2, 0, 1};
  static const int to_mode[PLAN_COUNT] = {0, 1, 2, 0, 2, 1, 3, 1};
  static const char *names[4] = {"HOLD", "CMA", "LMS", "HOLD (3)"};
  static plan_t plans[PLAN_COUNT];
  int window = 1 << PROBE_MODE_LOG2, end = tb_cycle() + (int)cycles;
  long switched_at[PLAN_COUNT], posted_at[PLAN_COUNT];
  unsigned posts[PLAN_COUNT], info_after[PLAN_COUNT];
  int phase[PLAN_COUNT]; /* 0 waiting for a post, 1 for the middle, 2 for the post after the change, 3 done */
  tb_sink_config(80, 0);
  for (int c = 0; c < PLAN_COUNT; c++) {
    plan_t plan = {DH_QAM256, 1, 6.92e6, 0, 0, 0, 6, 0, 0, 0};
    plans[c] = plan;
    acq_start(c, &plans[c], 6300 + (uint64_t)c);
    tb_allow_loss(c);
    reg_write(DH_CH_LOOPCTL(c), DH_LOOPCTL_OVERRIDE_MASK | DH_FIELD_PREP(DH_LOOPCTL_EQ_MODE, from_mode[c]));
    reg_write(DH_CH_MER_WINDOW(c), PROBE_MODE_LOG2);
    posts[c] = DH_FIELD_GET(reg_read(DH_CH_MER_INFO(c)), DH_MER_INFO_POSTS);
    phase[c] = -1; /* the first post may still close a window of the reset length */
    switched_at[c] = posted_at[c] = -1;
  }
  int busy = 1;
  while (busy && tb_cycle() + PROBE_MODE_POLL < end) {
    wait_cycles(PROBE_MODE_POLL);
    busy = 0;
    for (int c = 0; c < PLAN_COUNT; c++) {
      acq_probe_t *p = &acq_probe[c];
      unsigned info = reg_read(DH_CH_MER_INFO(c)), now = DH_FIELD_GET(info, DH_MER_INFO_POSTS);
      int posted = now != posts[c];
      posts[c] = now;
      if (phase[c] < 1 && posted) {
        phase[c]++;
        if (phase[c] == 1) switched_at[c] = p->decisions_total + window / 2;
      } else if (phase[c] == 1 && p->decisions_total >= switched_at[c]) {
        if (c != 7)
          reg_write(DH_CH_LOOPCTL(c), DH_LOOPCTL_OVERRIDE_MASK | DH_FIELD_PREP(DH_LOOPCTL_EQ_MODE, to_mode[c]));
        switched_at[c] = p->decisions_total;
        phase[c] = 2;
      } else if (phase[c] == 2 && posted) {
        posted_at[c] = p->decisions_total;
        info_after[c] = info;
        phase[c] = 3;
      }
      busy |= phase[c] < 3;
    }
  }
  for (int c = 0; c < PLAN_COUNT; c++) {
    int change = c < 6;
    long decisions = posted_at[c] - switched_at[c];
    printf("channel %d: EQ_MODE %s to %s, next post %ld decisions after the write (window %d), MER_INFO 0x%06x\n", c,
           names[from_mode[c]], names[to_mode[c]], decisions, window, info_after[c]);
    printf("PROBE-MER-MODE chan=%d from=%d to=%d decisions=%ld window=%d restart_expected=%d\n", c, from_mode[c],
           to_mode[c], decisions, window, change);
    SW_CHECK(phase[c] == 3, "channel %d: no post after the change", c);
    if (phase[c] != 3) continue;
    if (change) {
      SW_CHECK(decisions >= window - PROBE_MODE_SLACK && decisions <= window + 8 + PROBE_MODE_SLACK,
               "channel %d: EQ_MODE %s to %s, the next window closed %ld decisions after the change, not a new window "
               "of %d", c, names[from_mode[c]], names[to_mode[c]], decisions, window);
      SW_CHECK(DH_FIELD_GET(info_after[c], DH_MER_INFO_EQ_DD) == (to_mode[c] == 2),
               "channel %d: MER_INFO.EQ_DD %u after a change to %s", c,
               (unsigned)DH_FIELD_GET(info_after[c], DH_MER_INFO_EQ_DD), names[to_mode[c]]);
    } else {
      SW_CHECK(decisions < window - PROBE_MODE_SLACK,
               "channel %d: without a mode change the window closed %ld decisions after the write, not within the old "
               "window", c, decisions);
    }
  }
}

/* Run name and seed of the acquisition tables from NAME@SEED, as in acq_dispatch. */
static void probe_seed(const char *name) {
  static char test[64];
  const char *at = strchr(name, '@');
  size_t length = at ? (size_t)(at - name) : strlen(name);
  if (length >= sizeof test) length = sizeof test - 1;
  memcpy(test, name, length);
  test[length] = 0;
  acq_run_name = test;
  acq_run_seed = at ? atoi(at + 1) : 1;
  SW_CHECK(acq_run_seed >= 1, "test %s: seed must be 1 or more", name);
}

/* Returns 1 when the test name is one of this file's. */
static int probe_dispatch(const char *name, long cycles) {
  probe_seed(name);
  if (!strcmp(acq_run_name, "probe_mer_odd"))
    test_probe_mer(cycles);
  else if (!strcmp(name, "probe_dip"))
    test_probe_dip(cycles, 3700);
  else if (!strcmp(name, "probe_dip_2"))
    test_probe_dip(cycles, 3750);
  else if (!strcmp(name, "probe_mer_mode"))
    test_probe_mer_mode(cycles);
  else if (!strcmp(name, "echo_64"))
    test_echo(cycles, 0, DH_QAM64, 1);
  else if (!strcmp(name, "echo_128"))
    test_echo(cycles, 0, DH_QAM128, 1);
  else
    return 0;
  return 1;
}
