/* APB ACCESSES ACROSS A BLOCK RESET */
/* The testbench drives the access and the reset cycle by cycle and keeps
   the outcome, which tb_cross_result hands back. */
extern int tb_cross_result(int *data, int *err, int *follow, int *follow_err, int *follow_waits, int *loud);

#ifdef DH_SW_COROUTINE
static void reset_cross(int in_setup, int lead, int cycles, int write, unsigned addr, unsigned data, int strobe,
                        unsigned follow_addr) {
  req_edge = follow_addr;
  req_event = in_setup;
  req_chan = lead;
  req_offset = cycles;
  req_write = write;
  req_strobe = strobe;
  sw_yield(REQ_RESET_CROSS, (int)addr, (int)data);
}
#else
extern void tb_reset_cross(int in_setup, int lead, int cycles, int write, int addr, int data, int strobe,
                           int follow_addr);

static void reset_cross(int in_setup, int lead, int cycles, int write, unsigned addr, unsigned data, int strobe,
                        unsigned follow_addr) {
  tb_reset_cross(in_setup, lead, cycles, write, (int)addr, (int)data, strobe, (int)follow_addr);
}
#endif

/* Cycles after the rise that the testbench waits for PREADY */
#define CROSS_WATCHDOG 64

/* Side effect that an access could leave */
enum { AFTER_NONE, AFTER_REGISTER, AFTER_TABLE, AFTER_WINDOW, AFTER_CAPTURE };

typedef struct {
  const char *name;
  int write;
  unsigned addr;
  unsigned data;
  int strobe;
  int min_waits; /* wait states when served */
  int max_waits;
  int refused;   /* PSLVERR when served */
  int after;
  unsigned before; /* register reset value, or the table word loaded first */
  unsigned mask;   /* bits a served write leaves in the word */
  int read_value;  /* a served read returns before */
  int load;        /* table word written with before first */
  int may_land;    /* a write cut in its access phase may reach the table */
  int running;     /* the channel runs on its loaded SRRC set until the reset */
  int max_lead;    /* access cycles before the reset while running */
} cross_case_t;

#define SRRC_BEFORE 0x1357u
#define SRRC_WRITE 0x2468u
#define MAP_BEFORE 0x5Au
#define MAP_WRITE 0xA5u

static int cross_failures;
static int table_landed; /* table writes cut in their access phase that reached the RAM */

static void cross_check(int ok, const char *name, const char *where, int cycles, const char *what, long value,
                        long expected) {
  if (ok) return;
  cross_failures++;
  SW_CHECK(0, "%s, reset of %d cycles %s: %s %ld, expected %ld", name, cycles, where, what, value, expected);
}

/* 64-QAM at 6.92 MBaud with the loaded filter set, with no samples. Its
   matched filter still takes the SRRC RAM in its slots, so SRRC reads wait
   for 2 to 23 cycles. */
#define RUN_MODE (DH_FIELD_PREP(DH_MODE_ORDER, DH_ORDER_QAM64) | DH_MODE_ROLLOFF_LOADED_MASK)
#define RUN_RATIO 14512292u

/* Loads the table word; returns the word the access must leave alone. */
static unsigned cross_prepare(const cross_case_t *k, int chan) {
  if (k->load) reg_write(k->addr, k->before);
  if (k->running) {
    reg_write(DH_CH_MODE(chan), RUN_MODE);
    reg_write(DH_CH_RATIO(chan), RUN_RATIO);
    reg_write(DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK);
  }
  if (k->after == AFTER_WINDOW) return reg_read(k->addr);
  return k->before;
}

/* Reads back what the access could have changed and returns the word.
   served: it completed normally. cut_access: a write whose access phase the
   reset cut, which the contract lets reach a table RAM when its request
   left before the reset. */
static unsigned cross_after(const cross_case_t *k, int chan, int served, int cut_access, unsigned before,
                            const char *where, int cycles) {
  unsigned value, expected = before;
  switch (k->after) {
    case AFTER_CAPTURE:
      value = reg_read(DH_CAPTURE_STATUS);
      expected = served ? DH_CAPTURE_STATUS_BUSY_MASK : 0;
      cross_check(value == expected, k->name, where, cycles, "CAPTURE_STATUS reads", (long)value, (long)expected);
      if (served) {
        int err;
        block_reset(2, &err);
      }
      return value;
    case AFTER_NONE: return before;
    default: break;
  }
  if (served && !k->refused && k->after != AFTER_WINDOW) expected = k->data & k->mask;
  value = reg_read(k->addr);
  if (k->after == AFTER_TABLE && cut_access && k->may_land && value == (k->data & k->mask)) {
    printf("across a reset: %s, reset of %d cycles %s, reached the table\n", k->name, cycles, where);
    table_landed++;
    expected = value;
  }
  cross_check(value == expected, k->name, where, cycles, "word reads", (long)value, (long)expected);
  if (k->after == AFTER_REGISTER) {
    /* a served start without a mode leaves CONFIG_ERR */
    reg_write(k->addr, k->before);
    reg_write(DH_CH_STATUS(chan), 0xFFFFFFFFu);
  }
  return value;
}

/* The next transfers: ID, then a channel register and a table word written
   and read back. */
static void cross_next(int chan, const char *name, const char *where, int cycles) {
  unsigned agc = 0x000B0777u;
  unsigned id = reg_read(DH_ID);
  cross_check(id == DH_ID_VALUE, name, where, cycles, "ID reads", (long)id, (long)DH_ID_VALUE);
  reg_write(DH_CH_AGC(chan), agc);
  unsigned value = reg_read(DH_CH_AGC(chan));
  cross_check(value == agc, name, where, cycles, "next AGC write reads back", (long)value, (long)agc);
  reg_write(DH_CH_AGC(chan), DH_CH_AGC_RESET);
  reg_write(DH_CH_SRRC(chan, 3), 0x0321u);
  value = reg_read(DH_CH_SRRC(chan, 3));
  cross_check(value == 0x0321u, name, where, cycles, "next SRRC write reads back", (long)value, 0x0321);
}

/* One access with the reset placed by in_setup and lead. A setup phase in
   the rise cycle comes after the reset and is served. */
static void cross_run(const cross_case_t *k, int chan, int in_setup, int lead, int cycles, int *ready_seen,
                      int *served_early) {
  char where[64];
  int data, err, follow, follow_err, follow_waits, loud;
  int served = in_setup && lead > cycles;
  if (in_setup)
    snprintf(where, sizeof where, served ? "with the setup in the rise cycle" : "with the setup in reset cycle %d",
             lead);
  else
    snprintf(where, sizeof where, "after %d access cycles", lead);

  /* a table access is followed by a read of its own word, anything else by ID */
  unsigned follow_addr = k->load ? k->addr : DH_ID;
  unsigned before = cross_prepare(k, chan);
  reset_cross(in_setup, lead, cycles, k->write, k->addr, k->data, k->strobe, follow_addr);
  int ready = tb_cross_result(&data, &err, &follow, &follow_err, &follow_waits, &loud);
  *ready_seen = ready;
  cross_check(loud == 0, k->name, where, cycles, "cycles with PSLVERR high in reset or the rise cycle", loud, 0);

  if (ready > CROSS_WATCHDOG) {
    cross_check(0, k->name, where, cycles, "cycles after the rise without PREADY", CROSS_WATCHDOG, 1);
    block_reset(2, &err);
    cross_after(k, chan, 0, !in_setup && k->write, before, where, cycles);
    return;
  }
  if (ready <= 0) {
    /* served before the reset fell */
    cross_check(lead > k->min_waits, k->name, where, cycles, "PREADY at cycle from the rise", ready, 1);
    cross_check(err == k->refused, k->name, where, cycles, "PSLVERR", err, k->refused);
    if (k->read_value) cross_check((unsigned)data == before, k->name, where, cycles, "PRDATA", data, (long)before);
    (*served_early)++;
    return;
  }
  if (served) {
    cross_check(ready >= 1 + k->min_waits && ready <= 1 + k->max_waits, k->name, where, cycles,
                "PREADY at cycle from the rise", ready, 1 + k->min_waits);
    cross_check(err == k->refused, k->name, where, cycles, "PSLVERR", err, k->refused);
    if (k->read_value) cross_check((unsigned)data == before, k->name, where, cycles, "PRDATA", data, (long)before);
  } else {
    cross_check(ready == 1, k->name, where, cycles, "PREADY at cycle from the rise", ready, 1);
    cross_check(err == 1, k->name, where, cycles, "PSLVERR", err, 1);
    cross_check(data == 0, k->name, where, cycles, "PRDATA", data, 0);
  }
  cross_check(follow_err == 0, k->name, where, cycles, "PSLVERR of the read right after it", follow_err, 0);
  unsigned word = cross_after(k, chan, served, !in_setup && k->write, before, where, cycles);
  if (follow_addr == DH_ID) {
    cross_check((unsigned)follow == DH_ID_VALUE, k->name, where, cycles, "ID read right after it returns", follow,
                (long)DH_ID_VALUE);
  } else {
    cross_check((unsigned)follow == word, k->name, where, cycles, "table read right after it returns", follow,
                (long)word);
    cross_check(follow_waits >= 2 && follow_waits <= 23, k->name, where, cycles,
                "wait states of the table read right after it", follow_waits, 2);
  }
  cross_next(chan, k->name, where, cycles);
}

static void test_apb_reset(void) {
  int chan = channels - 1;
  unsigned srrc = DH_CH_SRRC(chan, 7);
  unsigned map_read = DH_MAP_WIN(chan, 200);
  unsigned map_write = DH_CH_MAP(chan, 9);
  unsigned capture_start = DH_FIELD_PREP(DH_CAPTURE_CTRL_CHANNEL, chan) | DH_CAPTURE_CTRL_START_MASK;
  const cross_case_t cases[] = {
      {"ID read", 0, DH_ID, 0, 0, 0, 0, 0, AFTER_NONE, DH_ID_VALUE, 0, 1, 0, 0, 0, 0},
      {"AGC read", 0, DH_CH_AGC(chan), 0, 0, 0, 0, 0, AFTER_NONE, DH_CH_AGC_RESET, 0, 1, 0, 0, 0, 0},
      {"AGC write", 1, DH_CH_AGC(chan), 0x000A1234u, 0xF, 0, 0, 0, AFTER_REGISTER, DH_CH_AGC_RESET, DH_CH_AGC_RW_MASK,
       0, 0, 0, 0, 0},
      {"MODE write", 1, DH_CH_MODE(chan), 0x00000312u, 0xF, 0, 0, 0, AFTER_REGISTER, DH_CH_MODE_RESET,
       DH_CH_MODE_RW_MASK, 0, 0, 0, 0, 0},
      {"CTRL ENABLE write", 1, DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK, 0xF, 0, 0, 0, AFTER_REGISTER, DH_CH_CTRL_RESET,
       DH_CH_CTRL_RW_MASK, 0, 0, 0, 0, 0},
      {"capture START write", 1, DH_CAPTURE_CTRL, capture_start, 0xF, 0, 0, 0, AFTER_CAPTURE, 0, 0, 0, 0, 0, 0, 0},
      {"SRRC read", 0, srrc, 0, 0, 2, 23, 0, AFTER_NONE, SRRC_BEFORE, 0, 1, 1, 0, 0, 0},
      {"SRRC write", 1, srrc, SRRC_WRITE, 0xF, 2, 23, 0, AFTER_TABLE, SRRC_BEFORE, 0xFFFF, 0, 1, 1, 0, 0},
      {"map window read", 0, map_read, 0, 0, 2, 3, 0, AFTER_NONE, MAP_BEFORE, 0, 1, 1, 0, 0, 0},
      {"MAP write", 1, map_write, MAP_WRITE, 0xF, 2, 3, 0, AFTER_TABLE, MAP_BEFORE, 0xFF, 0, 1, 1, 0, 0},
      {"capture window read", 0, DH_CAPTURE_ENTRY(17), 0, 0, 2, 2, 0, AFTER_WINDOW, 0, 0, 1, 0, 0, 0, 0},
      {"capture window write", 1, DH_CAPTURE_ENTRY(17), 0x00F000F0u, 0xF, 0, 0, 0, AFTER_WINDOW, 0, 0, 0, 0, 0, 0, 0},
      {"unmapped read", 0, DH_CH_AGC(channels), 0, 0, 0, 0, 1, AFTER_NONE, 0, 0, 0, 0, 0, 0, 0},
      {"unmapped write", 1, DH_CH_AGC(channels), 0xFFFFFFFFu, 0xF, 0, 0, 1, AFTER_NONE, 0, 0, 0, 0, 0, 0, 0},
      {"SRRC read while running", 0, srrc, 0, 0, 2, 23, 0, AFTER_NONE, SRRC_BEFORE, 0, 1, 1, 0, 1, 20},
      {"SRRC write while running", 1, srrc, SRRC_WRITE, 0xF, 2, 23, 0, AFTER_TABLE, SRRC_BEFORE, 0xFFFF, 0, 1, 0, 1, 0},
      {"SRRC write without lane 1", 1, srrc, SRRC_WRITE, 0x1, 0, 0, 1, AFTER_TABLE, SRRC_BEFORE, 0xFFFF, 0, 1, 0, 0, 0},
  };
  int runs = 0, served_early = 0;

  tb_sink_config(100, 0);
  for (size_t i = 0; i < sizeof cases / sizeof cases[0]; i++) {
    const cross_case_t *k = &cases[i];
    int first = cross_failures;
    char readies[128] = "";
    for (int cycles = 1; cycles <= 3; cycles++) {
      int ready;
      /* reset in the access phase, after each access cycle that must wait,
         or on a running channel every third cycle up to max_lead */
      for (int lead = 0; lead <= (k->running ? k->max_lead : k->min_waits); lead += k->running ? 3 : 1) {
        cross_run(k, chan, 0, lead, cycles, &ready, &served_early);
        runs++;
        if (lead == 0)
          snprintf(readies + strlen(readies), sizeof readies - strlen(readies), "%s%d", cycles > 1 ? " " : "",
                   ready);
      }
      /* setup phase in each reset cycle, then in the rise cycle */
      for (int lead = 1; lead <= cycles + 1; lead++) {
        cross_run(k, chan, 1, lead, cycles, &ready, &served_early);
        runs++;
      }
    }
    printf("across a reset: %-26s %s (PREADY cycle after the rise, resets of 1 to 3 in the access phase: %s)\n",
           k->name, cross_failures == first ? "pass" : "FAIL", readies);
    check_reset_map(k->name);
  }
  printf("across a reset: %d accesses, %d served before the reset fell, %d failed checks, %d table writes cut in "
         "their access phase reached the RAM\n",
         runs, served_early, cross_failures, table_landed);
}

/* Returns 1 when the test name is one of this file's. */
static int bus_dispatch(const char *test, long cycles) {
  (void)cycles;
  if (!strcmp(test, "apb_reset"))
    test_apb_reset();
  else
    return 0;
  return 1;
}
