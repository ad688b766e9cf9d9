/* 1024-QAM TARGET RUNS */
/* The design does not carry order 5 yet, so none of these runs is in a test
   list. Each starts order 5 and loads its 256-entry table, and both fail
   until the design and the register map take them. */
#define QAM1024_MER_MIN_DB 44.0
#define QAM1024_SER_ERRORS 2000
#define QAM1024_SER_SYMBOLS 900000 /* per channel and point, the most that one point may take */

/* Eight channels over the pull-in range at 6.92 MBaud (D = 1) and 1.74 MBaud
   (D = 2), at the four corners of +-12% carrier and +-4,000 ppm. Each must
   lock from the software start, with no automatic restart. */
static void qam1024_pullin(long cycles) {
  static const plan_t plans[PLAN_COUNT] = {
      {DH_QAM1024, 1, 6.92e6, 0, 4000, 0.12, 6, 0, 0, 0},  {DH_QAM1024, 1, 6.92e6, 0, -4000, -0.12, 6, 0, 0, 0},
      {DH_QAM1024, 1, 6.92e6, 0, -4000, 0.12, 6, 0, 0, 0}, {DH_QAM1024, 1, 6.92e6, 0, 4000, -0.12, 6, 0, 0, 0},
      {DH_QAM1024, 2, 1.74e6, 0, 4000, 0.12, 6, 0, 0, 0},  {DH_QAM1024, 2, 1.74e6, 0, -4000, -0.12, 6, 0, 0, 0},
      {DH_QAM1024, 2, 1.74e6, 0, -4000, 0.12, 6, 0, 0, 0}, {DH_QAM1024, 2, 1.74e6, 0, 4000, -0.12, 6, 0, 0, 0},
  };
  uint64_t draw = acq_seed_base(5900);
  int end = tb_cycle() + (int)cycles + ACQ_SLACK_CYCLES;
  tb_sink_config(80, 0);
  for (int c = 0; c < PLAN_COUNT; c++) {
    acq_start_gap(&draw);
    acq_start(c, &plans[c], acq_seed_base(5900) + (uint64_t)c);
  }
  acq_settle(0xFF, end, -1);
  for (int c = 0; c < PLAN_COUNT; c++) {
    acq_check_channel(c, QAM1024_MER_MIN_DB);
    SW_CHECK(acq_probe[c].restarts == 1, "channel %d: %d automatic restarts, 1024-QAM must lock without one", c,
             acq_probe[c].restarts - 1);
  }
}

/* The theoretical Es/N0 of 1e-3 comes from SciPy through the environment,
   because the testbench passes only those of 64- and 256-QAM as plusargs. */
static void qam1024_ser(long cycles) {
  const char *theory = getenv("DH_ES_N0_1024");
  es_n0_1024 = theory ? atof(theory) : 0;
  test_ser_closed(cycles, DH_QAM1024, 0, 1, QAM1024_SER_ERRORS, QAM1024_SER_SYMBOLS);
}

static int qam1024_dispatch(const char *name, long cycles) {
  static char test[64];
  const char *at = strchr(name, '@');
  size_t length = at ? (size_t)(at - name) : strlen(name);
  if (length >= sizeof test || strncmp(name, "qam1024_", 8)) return 0;
  memcpy(test, name, length);
  test[length] = 0;
  acq_run_name = test;
  acq_run_seed = at ? atoi(at + 1) : 1;
  SW_CHECK(acq_run_seed >= 1, "test %s: seed must be 1 or more", name);
  if (!strcmp(test, "qam1024_closed"))
    acq_target_run(cycles, DH_QAM1024, 4000, 0.10, 5700, QAM1024_MER_MIN_DB);
  else if (!strcmp(test, "qam1024_closed_mirror"))
    acq_target_run(cycles, DH_QAM1024, -4000, -0.10, 5800, QAM1024_MER_MIN_DB);
  else if (!strcmp(test, "qam1024_pullin"))
    qam1024_pullin(cycles);
  else if (!strcmp(test, "qam1024_ser"))
    qam1024_ser(cycles);
  else if (!strcmp(test, "qam1024_agc_step"))
    test_agc_step(cycles, 3700, DH_QAM1024, DH_QAM1024);
  else if (!strcmp(test, "qam1024_echo"))
    test_echo(cycles, 0, DH_QAM1024, 1);
  else
    SW_CHECK(0, "unknown test %s", name);
  return 1;
}
