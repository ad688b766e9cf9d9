/* MODE SWEEP */
/* Every cross of order, rate band, filter set, spectral inversion and
   equalizer mode, 120 in all, eight to a run over 15 runs. Runs 1 to 9
   hold the square orders and runs 10 to 15 the cross orders, so that the
   cross constellations can be rerun on their own. Channel c takes the
   filter set, inversion and equalizer mode from its bits, and the order and
   band of a pair that moves on by a fixed step per channel, so each pair
   meets each of the eight settings in exactly one run. Every run holds both
   equalizer modes, a square run all three square orders and a cross run
   both cross orders. */
#define MODES_RUNS 15
#define MODES_SQUARE_RUNS 9
#define MODES_SEED 9100

/* Symbol rates drawn per channel within the band of each D, kept inside
   the 2.05 to 4.6 input samples per symbol that RATIO accepts */
static const double modes_band[3][2] = {{3.5e6, 6.92e6}, {1.75e6, 3.88e6}, {1.75e6, 1.95e6}};

/* MER after lock. The equalizer note gives no noiseless figure per order,
   so every order is held to the requirement's 38 dB. */
static const double modes_mer_min[5] = {38.0, 38.0, 38.0, 38.0, 38.0};

static double modes_uniform(uint64_t *draw, double low, double high) {
  return low + (high - low) * (double)(splitmix(draw) >> 11) * (1.0 / 9007199254740992.0);
}

static void modes_plan(int run, int chan, uint64_t *draw, plan_t *p) {
  static const int square[3] = {DH_QAM16, DH_QAM64, DH_QAM256}, cross[2] = {DH_QAM32, DH_QAM128};
  int pair, band;
  memset(p, 0, sizeof *p);
  if (run < MODES_SQUARE_RUNS) {
    pair = (run + 2 * chan) % 9;
    band = pair / 3;
    p->order = square[pair % 3];
  } else {
    pair = (run - MODES_SQUARE_RUNS + chan) % 6;
    band = pair / 2;
    p->order = cross[pair % 2];
  }
  p->decim = 1 << band;
  p->baud = modes_uniform(draw, modes_band[band][0], modes_band[band][1]);
  p->clock_ppm = round(modes_uniform(draw, -4000, 4000));
  p->carrier_fraction = round(1000 * modes_uniform(draw, -0.12, 0.12)) / 1000;
  p->jitter = 6;
  p->loaded = chan & 1;
  p->invert = (chan >> 1) & 1;
}

static void test_acq_modes(long cycles) {
  static plan_t plans[PLAN_COUNT];
  int run = acq_run_seed - 1, end = tb_cycle() + (int)cycles + ACQ_SLACK_CYCLES, failed[PLAN_COUNT];
  uint64_t draw = MODES_SEED + 1000 * (uint64_t)run;
  SW_CHECK(run < MODES_RUNS, "mode sweep run %d of %d", run + 1, MODES_RUNS);
  if (run >= MODES_RUNS) return;
  tb_sink_config(80, 0);
  for (int c = 0; c < PLAN_COUNT; c++) {
    modes_plan(run, c, &draw, &plans[c]);
    dfe_at_start = c >> 2;
    if (c > 0) wait_cycles(1 + (int)(splitmix(&draw) % ACQ_START_GAP));
    acq_start(c, &plans[c], MODES_SEED + 1000 * (uint64_t)run + (uint64_t)c);
  }
  acq_settle(0xFF, end, -1);

  for (int c = 0; c < PLAN_COUNT; c++) {
    int before = sw_failures;
    unsigned active = reg_read(DH_CH_ACTIVE_MODE(c));
    SW_CHECK(DH_FIELD_GET(active, DH_MODE_DFE) == (unsigned)(c >> 2),
             "channel %d: ACTIVE_MODE 0x%08x, equalizer mode not as started", c, active);
    acq_check_channel(c, modes_mer_min[plans[c].order]);
    failed[c] = sw_failures != before;
  }

  for (int c = 0; c < PLAN_COUNT; c++) {
    const plan_t *p = &plans[c];
    acq_result_t *r = &acq_result[c];
    printf("MODES-ROW run=%d chan=%d order=%d decim=%d baud=%.3f rolloff=%.2f invert=%d eq=%s ppm=%+.0f "
           "carrier=%+.1f%% first_packet=%.0f mer=%.1f mer_reg=%.1f restarts=%d packets=%d result=%s\n",
           run + 1, c, 16 << p->order, p->decim, plan_exact_baud(p) * 1e-6, p->loaded ? srrc_rolloff : 0.15,
           p->invert, c >> 2 ? "dfe" : "linear", p->clock_ppm, 100 * p->carrier_fraction,
           r->locked ? r->lock_symbols : -1, r->measured ? r->mer_db : -1, r->measured ? r->mer_reg_db : -1,
           acq_probe[c].restarts - 1, tb_packets(c), failed[c] ? "fail" : "pass");
  }
}

static void test_acq_modes_start(void);
static void test_acq_mode_seven(long cycles);

static int modes_dispatch(const char *name, long cycles) {
  if (!strcmp(name, "acq_modes_start")) {
    test_acq_modes_start();
    return 1;
  }
  if (!strcmp(name, "acq_mode_seven")) {
    acq_run_name = "acq_mode_seven";
    test_acq_mode_seven(cycles);
    return 1;
  }
  if (strncmp(name, "acq_modes", 9) || (name[9] != 0 && name[9] != '@')) return 0;
  acq_run_name = "acq_modes";
  acq_run_seed = name[9] == '@' ? atoi(name + 10) : 1;
  SW_CHECK(acq_run_seed >= 1, "test %s: run must be 1 or more", name);
  if (acq_run_seed >= 1) test_acq_modes(cycles);
  return 1;
}

/* MODE STARTS */
/* The crosses of the 15 runs started group by group on the eight channels,
   each group for 1,200 symbols of its slowest channel. Every channel must
   take its mode and leave AGC within the AGC limit without a restart. This
   reaches the cover group's mode bins in the coverage build; acquisition
   is judged by the sweep itself. */
#define MODES_START_SYMBOLS 1200.0

static void test_acq_modes_start(void) {
  static plan_t plans[PLAN_COUNT];
  for (int run = 0; run < MODES_RUNS; run++) {
    uint64_t draw = MODES_SEED + 1000 * (uint64_t)run;
    double slowest = 1e9;
    for (int c = 0; c < PLAN_COUNT; c++) {
      if (acq_chan[c].running) reg_write(DH_CH_CTRL(c), 0);
      modes_plan(run, c, &draw, &plans[c]);
      dfe_at_start = c >> 2;
      tb_restart_stream(c);
      acq_start(c, &plans[c], MODES_SEED + 1000 * (uint64_t)run + (uint64_t)c);
      if (plan_exact_baud(&plans[c]) < slowest) slowest = plan_exact_baud(&plans[c]);
    }
    wait_cycles((int)(MODES_START_SYMBOLS / slowest * 384e6));
    for (int c = 0; c < PLAN_COUNT; c++) {
      unsigned lock = reg_read(DH_CH_LOCK(c)), status = reg_read(DH_CH_STATUS(c));
      unsigned active = reg_read(DH_CH_ACTIVE_MODE(c));
      SW_CHECK(DH_FIELD_GET(active, DH_MODE_DFE) == (unsigned)(c >> 2) &&
                   DH_FIELD_GET(active, DH_MODE_ORDER) == (unsigned)plans[c].order &&
                   (active & DH_ACTIVE_MODE_RUNNING_MASK),
               "group %d channel %d: ACTIVE_MODE 0x%08x", run + 1, c, active);
      SW_CHECK((lock & DH_LOCK_AGC_MASK) && acq_state(lock) >= 2 && !(status & DH_STATUS_AUTO_RESTART_MASK),
               "group %d channel %d: LOCK 0x%03x, STATUS 0x%08x after %.0f symbols", run + 1, c, lock, status,
               MODES_START_SYMBOLS);
      reg_write(DH_CH_STATUS(c), status);
    }
    printf("group %d: eight modes started and out of AGC\n", run + 1);
  }
}

/* A MODE CHANGE BESIDE SEVEN LOCKED CHANNELS */
/* Eight 256-QAM channels acquire blind. Channel 0 is then stopped and
   started in 64-QAM at 3.8 MBaud and D = 2, an NCO step of 0.95, so its
   timing loop skips inputs once locked. The other seven must keep every
   lock bit, lose no packet and set no loss or restart status while it
   reacquires. */
static void test_acq_mode_seven(long cycles) {
  static plan_t plans[PLAN_COUNT];
  static const plan_t retuned = {DH_QAM64, 2, 3.8e6, 0, -2500, 0.08, 6, 0, 0, 0};
  static plan_t changed;
  int end = tb_cycle() + (int)cycles + ACQ_SLACK_CYCLES, packets[PLAN_COUNT];
  tb_sink_config(80, 0);
  for (int c = 0; c < PLAN_COUNT; c++) {
    plan_t plan = {DH_QAM256, 1, 6.92e6, 0, (c & 1 ? -1 : 1) * (4000 - 500 * c), (c & 2 ? -1 : 1) * 0.10, 6, 0, 0, 0};
    plans[c] = plan;
    acq_start(c, &plans[c], 9500 + (uint64_t)c);
  }
  acq_settle(0xFF, end, -1);
  for (int c = 0; c < PLAN_COUNT; c++) acq_check_channel(c, ACQ_MER_MIN_DB);

  for (int c = 1; c < PLAN_COUNT; c++) {
    unsigned lock = reg_read(DH_CH_LOCK(c));
    SW_CHECK((lock & DH_LOCK_FRAME_MASK), "channel %d: LOCK 0x%03x before the mode change", c, lock);
    reg_write(DH_CH_STATUS(c), reg_read(DH_CH_STATUS(c)));
    packets[c] = tb_packets(c);
  }
  /* packets already in the output path leave before the new stream starts */
  reg_write(DH_CH_CTRL(0), 0);
  wait_cycles(20000);
  changed = retuned;
  wait_base[0] = tb_packets(0);
  tb_restart_stream(0);
  acq_start(0, &changed, 9600);
  acq_settle(0x01, end, acq_chan[0].enabled);
  acq_check_channel(0, ACQ_MER_MIN_DB);
  printf("channel 0: step %u (%.3f), %d inputs without an interpolant since the start\n", plan_step(&changed),
         ldexp(plan_step(&changed), -24), acq_probe[0].skips);
  SW_CHECK(acq_probe[0].skips > 0, "channel 0: no interpolator skip at a step of 0.95");

  for (int c = 1; c < PLAN_COUNT; c++) {
    unsigned lock = reg_read(DH_CH_LOCK(c)), status = reg_read(DH_CH_STATUS(c));
    SW_CHECK(lock == (ACQ_LOCK_ALL | DH_FIELD_PREP(DH_LOCK_SEQ_STATE, ACQ_STATE_TRACK)) && !(status & ACQ_LOSSES),
             "channel %d: LOCK 0x%03x, STATUS 0x%08x after channel 0 changed its mode", c, lock, status);
    SW_CHECK(tb_packets(c) > packets[c], "channel %d: no packet while channel 0 reacquired", c);
    printf("channel %d: LOCK 0x%03x, STATUS 0x%08x, %d packets while channel 0 reacquired\n", c, lock, status,
           tb_packets(c) - packets[c]);
  }
}
