/* RETURNS ON TWO CHANNELS */
/* These runs take the two-channel build, noiseless channels at 6.92 MBaud,
   roll-off 0.15, started by CTRL.ENABLE and left to the sequencer. From
   their start LOCK and STATUS of both channels are read every RETURN_READ_MIN
   to RETURN_READ_MAX cycles, drawn. */
#define RETURN_READ_MIN 200
#define RETURN_READ_MAX 300
#define RETURN_LOCK_SYMBOLS 60000
#define RETURN_PACKETS 13
#define RETURN_FORBIDDEN (PATH_LOCK_EVENTS & ~DH_STATUS_DEINT_LOST_MASK)

typedef struct {
  unsigned lock;   /* last read */
  unsigned fell;   /* LOCK bits that fell at the last read */
  unsigned falls;  /* LOCK bits that fell between two reads since the last clear */
  unsigned status; /* STATUS bits read since the last clear */
  long reads, ts_clear;
  int locked_at;   /* cycle of the first read with LOCK.TS, -1 before */
  int ts_packets;  /* sink packets at the last rise of LOCK.TS */
} return_watch_t;

static return_watch_t return_watch[2];
static uint64_t return_draw;

static void return_clear(int chan) {
  return_watch_t *w = &return_watch[chan];
  path_clear_status(chan);
  w->falls = w->status = 0;
  w->reads = w->ts_clear = 0;
}

static unsigned return_read(int chan) {
  return_watch_t *w = &return_watch[chan];
  unsigned lock = reg_read(DH_CH_LOCK(chan)), status = reg_read(DH_CH_STATUS(chan));
  if (lock != w->lock)
    printf("channel %d: LOCK 0x%03x at %.0f symbols, STATUS 0x%08x\n", chan, lock,
           path_symbols(chan, tb_cycle() - path_enabled[chan]), status);
  if ((lock & DH_LOCK_TS_MASK) && !(w->lock & DH_LOCK_TS_MASK)) w->ts_packets = tb_packets(chan);
  if ((lock & DH_LOCK_TS_MASK) && w->locked_at < 0) {
    w->locked_at = tb_cycle();
    path_locked[chan] = w->locked_at;
    path_meter_start(chan);
    printf("channel %d: LOCK.TS after %.0f symbols\n", chan, path_symbols(chan, w->locked_at - path_enabled[chan]));
  }
  w->fell = w->lock & ~lock & TWO_LOCK_BITS;
  w->falls |= w->fell;
  w->status |= status;
  w->reads++;
  w->ts_clear += !(lock & DH_LOCK_TS_MASK);
  w->lock = lock;
  return lock;
}

static void return_wait(void) {
  wait_cycles(RETURN_READ_MIN + (int)(splitmix(&return_draw) % (RETURN_READ_MAX - RETURN_READ_MIN + 1)));
}

/* LOCK.TS held with RETURN_PACKETS packets since its last rise */
static int return_settled(int chan) {
  return_watch_t *w = &return_watch[chan];
  return (w->lock & DH_LOCK_TS_MASK) && tb_packets(chan) - w->ts_packets >= RETURN_PACKETS;
}

static void return_start(int chan, const plan_t *p, const dh_tx_cfg_t *cfg, int dfe) {
  return_watch_t *w = &return_watch[chan];
  memset(w, 0, sizeof *w);
  w->locked_at = -1;
  path_seq_start(chan, p, cfg, dfe);
}

/* Reads both channels until each has reached LOCK.TS, or has run
   RETURN_LOCK_SYMBOLS without it; returns the mask of locked channels. */
static int return_acquire(const plan_t plans[2]) {
  long limit = path_cycles_for(&plans[0], RETURN_LOCK_SYMBOLS);
  int start = tb_cycle(), locked = 0;
  while (locked != 0x3 && tb_cycle() - start < limit) {
    return_wait();
    for (int c = 0; c < 2; c++)
      if (return_read(c) & DH_LOCK_TS_MASK) locked |= 1 << c;
  }
  for (int c = 0; c < 2; c++)
    SW_CHECK((locked >> c) & 1, "channel %d: no LOCK.TS within %d symbols, LOCK 0x%03x", c, RETURN_LOCK_SYMBOLS,
             return_watch[c].lock);
  return locked;
}

/* DRIFT */
/* Both channels 256-QAM from -4,000 ppm and +5% carrier offset. The clock
   and carrier ramp at the rate of test-tb-drift for DRIFT_TWO_SYMBOLS, from
   DRIFT_TWO_DELAY symbols after both hold LOCK.TS, or in the early variant
   on each channel as soon as its first packet has arrived. Over the ramp and
   the DRIFT_TWO_TAIL symbols after it, in which the packets sent during the
   ramp arrive, every read must show LOCK.TS and no LOCK bit may fall, STATUS
   must show no lock event, and no packet may leave with TUSER set. The
   channel's count of uncorrectable packets must grow by as many as left
   with TUSER set. */
#define DRIFT_TWO_SYMBOLS 30000
#define DRIFT_TWO_DELAY 4000
#define DRIFT_TWO_TAIL 3000

enum { DRIFT_WAIT, DRIFT_RAMP, DRIFT_TAIL, DRIFT_DONE };

static void test_drift_two(int seed, int early) {
  plan_t plans[2];
  dh_tx_cfg_t cfg;
  double seconds = DRIFT_CYCLES / 384e6;
  int phase[2] = {DRIFT_WAIT, DRIFT_WAIT}, ramp_at[2] = {-1, -1}, end_at[2] = {0, 0}, tuser[2] = {0, 0};
  int errors = tb_errors();
  unsigned uncorrectable[2] = {0, 0};
  return_draw = 7000 + 1000 * (uint64_t)seed + (uint64_t)early;
  tb_sink_config(PATH_SINK_READY, 0);
  for (int c = 0; c < 2; c++) {
    plan_t plan = {DH_QAM256, 1, 6.92e6, 0, -4000, 0.05, 6, 0, 0, 0};
    plans[c] = plan;
    path_tx_config(&plans[c], 7100 + (uint64_t)c + 10 * (uint64_t)early + 100 * (uint64_t)(seed - 1), &cfg);
    path_draw_phases(&cfg);
    cfg.clock_limit = 4000;
    return_start(c, &plans[c], &cfg, 0);
  }

  long limit = path_cycles_for(&plans[0], RETURN_LOCK_SYMBOLS);
  int start = tb_cycle();
  while (phase[0] != DRIFT_DONE || phase[1] != DRIFT_DONE) {
    return_wait();
    int now = tb_cycle();
    if (!early && ramp_at[0] < 0 && return_watch[0].locked_at >= 0 && return_watch[1].locked_at >= 0)
      ramp_at[0] = ramp_at[1] = now + (int)path_cycles_for(&plans[0], DRIFT_TWO_DELAY);
    for (int c = 0; c < 2; c++) {
      return_watch_t *w = &return_watch[c];
      return_read(c);
      if (early && ramp_at[c] < 0 && tb_packets(c) > 0) ramp_at[c] = now;
      if (phase[c] == DRIFT_WAIT && ramp_at[c] >= 0 && now >= ramp_at[c]) {
        return_clear(c);
        tuser[c] = tb_tuser(c);
        uncorrectable[c] = path_uncorrectable(c);
        path_report_meter(c, "before the ramp");
        path_meter_start(c);
        dh_tx_drift_now(c, 8000 / seconds, -0.10 * plan_exact_baud(&plans[c]) / seconds);
        end_at[c] = now + (int)path_cycles_for(&plans[c], DRIFT_TWO_SYMBOLS);
        phase[c] = DRIFT_RAMP;
        printf("channel %d: ramp from %.0f symbols after the start, LOCK 0x%03x, %d packets\n", c,
               path_symbols(c, now - path_enabled[c]), w->lock, tb_packets(c));
      } else if (phase[c] == DRIFT_RAMP && now >= end_at[c]) {
        dh_tx_drift_now(c, 0, 0);
        path_report_meter(c, "at the end of the ramp");
        end_at[c] = now + (int)path_cycles_for(&plans[c], DRIFT_TWO_TAIL);
        phase[c] = DRIFT_TAIL;
      } else if (phase[c] == DRIFT_TAIL && now >= end_at[c]) {
        phase[c] = DRIFT_DONE;
      }
    }
    if (now - start >= limit && (phase[0] == DRIFT_WAIT || phase[1] == DRIFT_WAIT)) break;
  }

  for (int c = 0; c < 2; c++) {
    return_watch_t *w = &return_watch[c];
    if (phase[c] != DRIFT_DONE) {
      SW_CHECK(0, "channel %d: no ramp, LOCK 0x%03x and %d packets after %d symbols", c, w->lock, tb_packets(c),
               RETURN_LOCK_SYMBOLS);
      continue;
    }
    int flagged = tb_tuser(c) - tuser[c];
    unsigned counted = path_uncorrectable(c) - uncorrectable[c];
    printf("channel %d: %d packets, %d with TUSER set and %u counted uncorrectable during the ramp, STATUS 0x%08x, "
           "LOCK.TS clear in %ld of %ld reads\n",
           c, tb_packets(c), flagged, counted, w->status, w->ts_clear, w->reads);
    SW_CHECK(!w->falls, "channel %d: LOCK bits 0x%03x fell during the ramp", c, w->falls);
    SW_CHECK(!w->ts_clear, "channel %d: LOCK.TS clear in %ld of %ld reads during the ramp", c, w->ts_clear, w->reads);
    SW_CHECK(!(w->status & PATH_LOCK_EVENTS), "channel %d: lock events in STATUS 0x%08x during the ramp", c,
             w->status & PATH_LOCK_EVENTS);
    SW_CHECK(flagged == 0, "channel %d: %d uncorrectable packets during the ramp", c, flagged);
    SW_CHECK(counted == (unsigned)flagged,
             "channel %d: %u uncorrectable packets counted in the register during the ramp, %d with TUSER set", c,
             counted, flagged);
  }
  SW_CHECK(tb_errors() == errors, "%d scoreboard and trace errors during the ramps", tb_errors() - errors);
  for (int c = 0; c < 2; c++)
    if (phase[c] == DRIFT_DONE) path_seq_counters(c);
}

/* NOISE BURST */
/* Channel 0 carries 64-QAM with decision feedback on the in-span echo
   profile and channel 1 256-QAM, linear and without echoes, both at
   +500 ppm and +2% carrier offset. Once both hold LOCK.TS and have sent
   RETURN_PACKETS packets, complex white noise over the whole 16 Msps band,
   as strong as the main path's signal, is added to both inputs for
   BURST_TWO_SYMBOLS. Over the ECHO_RETURN_SYMBOLS after its end STATUS may
   show no automatic restart and no LOCK.CARRIER event, and at their end
   each channel must hold LOCK.EQ_DD and LOCK.TS. A channel that rides
   through the burst without a fall meets this too. The return is taken
   from the first read of the last span with both bits set. The MER over
   ECHO_MER_SYMBOLS from the return is held against the equalizer note's
   figure for the in-span profile on channel 0 and the requirements' 38 dB
   on channel 1. */
#define BURST_TWO_SYMBOLS 500
#define BURST_TWO_MER_256 38.0

static void test_burst_two(int seed) {
  plan_t plans[2];
  dh_tx_cfg_t cfg;
  int ready = 0, back = 0, back_at[2] = {-1, -1};
  return_draw = 7300 + 1000 * (uint64_t)seed;
  tb_sink_config(PATH_SINK_READY, 0);
  for (int c = 0; c < 2; c++) {
    plan_t plan = {c ? DH_QAM256 : DH_QAM64, 1, 6.92e6, 0, 500, 0.02, 6, 0, 0, 0};
    plans[c] = plan;
    path_tx_config(&plans[c], 7400 + (uint64_t)c + 100 * (uint64_t)(seed - 1), &cfg);
    path_draw_phases(&cfg);
    if (c == 0) echo_profile(&cfg, ECHO_IN_SPAN);
    return_start(c, &plans[c], &cfg, c == 0);
  }
  int locked = return_acquire(plans);
  if (locked != 0x3) return;
  long limit = path_cycles_for(&plans[0], RETURN_PACKETS * 204.0 + 4000);
  for (int start = tb_cycle(); ready != 0x3 && tb_cycle() - start < limit;) {
    return_wait();
    for (int c = 0; c < 2; c++) {
      return_read(c);
      if (return_settled(c)) ready |= 1 << c;
    }
  }
  SW_CHECK(ready == 0x3, "channel mask 0x%x: LOCK.TS with %d packets not reached before the burst", ~ready & 0x3,
           RETURN_PACKETS);
  if (ready != 0x3) return;

  /* Es/N0 over the band equal to fs / Rs puts the noise power at the main
     path's signal power. The echoes of channel 0 add 0.2 dB of signal. */
  for (int c = 0; c < 2; c++) {
    path_report_meter(c, "before the burst");
    return_clear(c);
    tb_allow_loss(c);
    dh_tx_noise_now(c, 10 * log10(DH_SAMPLE_RATE / plan_exact_baud(&plans[c])));
  }
  wait_cycles((int)path_cycles_for(&plans[0], BURST_TWO_SYMBOLS));
  for (int c = 0; c < 2; c++) dh_tx_noise_now(c, 0);
  int burst_end = tb_cycle();
  printf("noise burst of %d symbols at Es/N0 %.2f dB ended at cycle %d\n", BURST_TWO_SYMBOLS,
         10 * log10(DH_SAMPLE_RATE / plan_exact_baud(&plans[0])), burst_end);

  long window = path_cycles_for(&plans[0], ECHO_RETURN_SYMBOLS);
  while (tb_cycle() - burst_end < window) {
    return_wait();
    for (int c = 0; c < 2; c++) {
      unsigned both = DH_LOCK_EQ_DD_MASK | DH_LOCK_TS_MASK, lock = return_read(c);
      if ((lock & both) != both) {
        back_at[c] = -1;
      } else if (back_at[c] < 0) {
        back_at[c] = tb_cycle();
        path_meter_start(c);
      }
    }
  }

  for (int c = 0; c < 2; c++) {
    return_watch_t *w = &return_watch[c];
    int fell = (w->status & (DH_STATUS_EQ_DD_FALL_MASK | DH_STATUS_TS_LOCK_FALL_MASK)) != 0;
    if (back_at[c] >= 0) back |= 1 << c;
    printf("channel %d after the burst: STATUS 0x%08x, LOCK 0x%03x, LOCK bits that fell 0x%03x, ", c, w->status,
           w->lock, w->falls);
    if (back_at[c] >= 0 && fell)
      printf("LOCK.EQ_DD and LOCK.TS again %.0f symbols after the burst\n", path_symbols(c, back_at[c] - burst_end));
    else if (back_at[c] >= 0)
      printf("rode through the burst with LOCK.EQ_DD and LOCK.TS\n");
    else
      printf("not back\n");
    SW_CHECK(!(w->status & DH_STATUS_AUTO_RESTART_MASK), "channel %d: restarted after the burst", c);
    SW_CHECK(!(w->status & (DH_STATUS_CARRIER_LOCK_FALL_MASK | DH_STATUS_CARRIER_LOCK_RISE_MASK)),
             "channel %d: carrier lock event in STATUS 0x%08x after the burst", c, w->status);
    SW_CHECK(back_at[c] >= 0, "channel %d: no LOCK.EQ_DD and LOCK.TS within %d symbols of the burst, LOCK 0x%03x", c,
             ECHO_RETURN_SYMBOLS, w->lock);
  }
  if (back) {
    SW_CHECK(path_wait_symbols(back, ECHO_MER_SYMBOLS, path_cycles_for(&plans[0], 1.2 * ECHO_MER_SYMBOLS)),
             "too few symbols matched after the return");
    for (int c = 0; c < 2; c++) {
      if (!((back >> c) & 1)) continue;
      double floor = c == 0 ? echo_mer_min[ECHO_IN_SPAN][1] : BURST_TWO_MER_256;
      path_report_meter(c, "after the return");
      SW_CHECK(path_meter_mer(c) >= floor, "channel %d after the return: MER %.2f dB below %.1f dB", c,
               path_meter_mer(c), floor);
    }
  }
  for (int c = 0; c < 2; c++) path_seq_counters(c);
}

/* FRAME-LOCK FALLS */
/* Both channels 256-QAM with a clock offset within 300 ppm and a carrier
   offset within 2% of the symbol rate, drawn from the seed. Once both hold
   LOCK.TS with RETURN_PACKETS packets, FSYNC of each channel is written with
   its own pair of HITS h and MISSES m, 1 to 4 each, so that seeds 1 to 8
   take all 16 pairs. Then FALL_RUNS times per channel, each time it holds
   LOCK.TS with RETURN_PACKETS packets since the last rise, the transmitter
   breaks m - 1 sync bytes in a row, sends FALL_GOOD good packets and breaks
   m in a row. Each broken byte is replaced before RS coding, so every
   codeword is valid.

   By the back-end note frame lock must hold at m - 1 misses and fall at the
   m-th. The fall takes the equalizer back to constant modulus without a
   restart (sequencer note, Equalizer fallback), and frame sync relocks from
   the first clean symbol within the note's 52 packets at HITS 3, one more
   for each further hit. So within that many packets of the fall LOCK.FRAME,
   LOCK.TS and LOCK.EQ_DD must be set again, all three at one read. Up to
   the next run of breaks FRAME and TS may not fall again once a read has
   shown both, and EQ_DD may not fall again once a read has shown it. Before
   FRAME and TS are back, a frame lock taken on a false candidate at low
   HITS can fall and take EQ_DD with it (Equalizer fallback), so an EQ_DD
   fall read together with a FRAME fall is not judged there. From one run
   of breaks to the next STATUS may show no event but the falls of FRAME,
   TS and EQ_DD and the packets lost in the deinterleaver, and LOCK.AGC,
   TIMING and CARRIER must hold. */
#define FALL_RUNS 3
#define FALL_GOOD 6
#define FALL_RELOCK_PACKETS 52
#define FALL_NOTE_HITS 3
#define FALL_SIGNAL_PACKETS 2 /* from the m-th broken byte leaving the transmitter to the fall */
#define FALL_PAIRS 16
#define FALL_ALLOWED (DH_STATUS_FRAME_LOCK_FALL_MASK | DH_STATUS_TS_LOCK_FALL_MASK | DH_STATUS_EQ_DD_FALL_MASK)
#define FALL_HELD (DH_LOCK_AGC_MASK | DH_LOCK_TIMING_MASK | DH_LOCK_CARRIER_MASK)
#define FALL_RETURNED (DH_LOCK_EQ_DD_MASK | DH_LOCK_FRAME_MASK | DH_LOCK_TS_MASK)

enum { FALL_SETTLE, FALL_ARMED, FALL_DOWN, FALL_UP, FALL_END };

typedef struct {
  int hits, misses;
  int state, runs;
  long first_break, last_break; /* the m - 1 run and the last packet of the m run */
  int armed_at, sent_at, fell_at, back_at, eq_at, returned_at, deadline, settle_limit;
  int early, fell_again_at;
  unsigned risen;      /* EQ_DD seen set since the fall */
  unsigned fell_again; /* FALL_RETURNED bits that fell again */
  int lost_before;
  unsigned uncorrectable_before;
} fall_chan_t;

static fall_chan_t fall_chan[2];
static int fall_tally[FALL_PAIRS][2]; /* falls and met falls per pair */

static long fall_packets(const fall_chan_t *f) {
  return FALL_RELOCK_PACKETS + (f->hits > FALL_NOTE_HITS ? f->hits - FALL_NOTE_HITS : 0);
}

static uint8_t fall_value(void) {
  uint8_t value;
  do value = (uint8_t)splitmix(&return_draw);
  while (value == 0x47 || value == 0xB8);
  return value;
}

/* The verdict of the last run of breaks, once the next starts or the run
   ends. */
static void fall_close(int chan, const plan_t *p) {
  fall_chan_t *f = &fall_chan[chan];
  return_watch_t *w = &return_watch[chan];
  double packet = 204.0 * 8 / dh_qam_bits(p->order);
  unsigned restarted = w->status & DH_STATUS_AUTO_RESTART_MASK, held = w->falls & FALL_HELD;
  unsigned beyond = w->status & RETURN_FORBIDDEN & ~(FALL_ALLOWED | DH_STATUS_AUTO_RESTART_MASK);
  int fell = f->fell_at >= 0, back = f->back_at >= 0, eq = f->eq_at >= 0, returned = f->returned_at >= 0;
  int met = fell && !f->early && returned && !f->fell_again && !restarted && !beyond && !held;
  int pair = 4 * (f->misses - 1) + f->hits - 1;
  char what[64];
  snprintf(what, sizeof what, "fall %d (HITS %d, MISSES %d)", f->runs, f->hits, f->misses);
  printf("FALL chan=%d hits=%d misses=%d run=%d fell=%.0f back=%.0f eq_dd=%.0f returned=%.0f limit=%ld packets=%.0f "
         "fell_again=0x%03x status=0x%08x falls=0x%03x lost=%d uncorrectable=%u met=%d\n",
         chan, f->hits, f->misses, f->runs, fell ? path_symbols(chan, f->fell_at - f->sent_at) : -1,
         back ? path_symbols(chan, f->back_at - f->fell_at) / packet : -1,
         eq ? path_symbols(chan, f->eq_at - f->fell_at) / packet : -1,
         returned ? path_symbols(chan, f->returned_at - f->fell_at) / packet : -1, fall_packets(f),
         path_symbols(chan, tb_cycle() - f->armed_at) / packet, f->fell_again, w->status, w->falls,
         tb_lost(chan) - f->lost_before, path_uncorrectable(chan) - f->uncorrectable_before, met);
  SW_CHECK(!f->early, "channel %d: %s: LOCK.FRAME fell before the last of %d broken sync bytes in a row was sent", chan,
           what, f->misses);
  SW_CHECK(fell, "channel %d: %s: no LOCK.FRAME fall within %d packets of the last of %d broken sync bytes", chan, what,
           FALL_SIGNAL_PACKETS, f->misses);
  if (fell) {
    SW_CHECK(back, "channel %d: %s: no LOCK.FRAME and LOCK.TS within %ld packets of the frame lock fall", chan, what,
             fall_packets(f));
    SW_CHECK(!back || returned,
             "channel %d: %s: no LOCK.EQ_DD together with LOCK.FRAME and LOCK.TS within %ld packets of the frame lock "
             "fall",
             chan, what, fall_packets(f));
  }
  SW_CHECK(!f->fell_again,
           "channel %d: %s: LOCK bits 0x%03x fell again, the first %.0f symbols after the frame lock fall", chan, what,
           f->fell_again, path_symbols(chan, f->fell_again_at - f->fell_at));
  SW_CHECK(!restarted, "channel %d: %s: restarted, STATUS 0x%08x", chan, what, w->status);
  SW_CHECK(!beyond, "channel %d: %s: STATUS 0x%08x beyond the fallback", chan, what, beyond);
  SW_CHECK(!held, "channel %d: %s: LOCK bits 0x%03x fell", chan, what, held);
  fall_tally[pair][0]++;
  fall_tally[pair][1] += met;
}

static void fall_arm(int chan) {
  fall_chan_t *f = &fall_chan[chan];
  return_clear(chan);
  f->lost_before = tb_lost(chan);
  f->uncorrectable_before = path_uncorrectable(chan);
  f->first_break = dh_tx_break_sync(chan, 0, f->misses - 1, fall_value());
  long second = dh_tx_break_sync(chan, f->misses - 1 + FALL_GOOD, f->misses, fall_value());
  SW_CHECK(f->first_break >= 0 && second >= 0, "channel %d: the transmitter took no more runs of broken sync bytes",
           chan);
  f->last_break = second + f->misses - 1;
  f->armed_at = tb_cycle();
  f->sent_at = f->fell_at = f->back_at = f->eq_at = f->returned_at = -1;
  f->early = 0;
  f->risen = f->fell_again = 0;
  f->runs++;
  f->state = FALL_ARMED;
  printf("channel %d: fall %d, %d sync bytes broken from packet %ld, %d from packet %ld, at %.0f symbols\n", chan,
         f->runs, f->misses - 1, f->first_break, f->misses, second,
         path_symbols(chan, f->armed_at - path_enabled[chan]));
}

static void fall_step(int chan, const plan_t *p) {
  fall_chan_t *f = &fall_chan[chan];
  return_watch_t *w = &return_watch[chan];
  double packet = 204.0 * 8 / dh_qam_bits(p->order);
  int now = tb_cycle();
  unsigned lock = return_read(chan);

  /* falls again, from the frame lock fall to the verdict */
  if (f->runs && f->fell_at >= 0 && f->state != FALL_ARMED) {
    unsigned watched = f->back_at >= 0 ? DH_LOCK_FRAME_MASK | DH_LOCK_TS_MASK : 0;
    if ((f->risen & DH_LOCK_EQ_DD_MASK) && (f->back_at >= 0 || !(w->fell & DH_LOCK_FRAME_MASK)))
      watched |= DH_LOCK_EQ_DD_MASK;
    unsigned again = w->fell & watched;
    if (again && !f->fell_again) {
      f->fell_again_at = now;
      printf("channel %d: LOCK 0x%03x %.0f symbols after the frame lock fall of fall %d\n", chan, lock,
             path_symbols(chan, now - f->fell_at), f->runs);
    }
    f->fell_again |= again;
    f->risen |= lock & DH_LOCK_EQ_DD_MASK;
  }

  switch (f->state) {
    case FALL_SETTLE:
      if (return_settled(chan)) {
        if (f->runs) fall_close(chan, p);
        if (f->runs == FALL_RUNS) {
          f->state = FALL_END;
          break;
        }
        fall_arm(chan);
      } else if (now >= f->settle_limit) {
        if (f->runs) fall_close(chan, p);
        SW_CHECK(0, "channel %d: LOCK.TS with %d packets not back within %d symbols of fall %d, LOCK 0x%03x", chan,
                 RETURN_PACKETS, RETURN_LOCK_SYMBOLS, f->runs, lock);
        f->state = FALL_END;
      }
      break;
    case FALL_ARMED:
      if (f->sent_at < 0 && dh_tx_next_packet(chan) > f->last_break) f->sent_at = now;
      if (w->fell & DH_LOCK_FRAME_MASK) {
        f->early = f->sent_at < 0;
        f->fell_at = now;
        f->deadline = now + (int)path_cycles_for(p, fall_packets(f) * packet);
        f->state = FALL_DOWN;
      } else if (f->sent_at >= 0 && now - f->sent_at > path_cycles_for(p, FALL_SIGNAL_PACKETS * packet)) {
        f->settle_limit = now + (int)path_cycles_for(p, RETURN_LOCK_SYMBOLS);
        f->state = FALL_SETTLE;
      }
      break;
    case FALL_DOWN:
      if (f->eq_at < 0 && (lock & DH_LOCK_EQ_DD_MASK)) f->eq_at = now;
      if (f->back_at < 0 && (lock & DH_LOCK_FRAME_MASK) && (lock & DH_LOCK_TS_MASK)) f->back_at = now;
      if ((lock & FALL_RETURNED) == FALL_RETURNED) {
        f->returned_at = now;
        f->state = FALL_UP;
        break;
      }
      if (now >= f->deadline) {
        printf("channel %d: fall %d not back within %ld packets, LOCK 0x%03x, STATUS 0x%08x\n", chan, f->runs,
               fall_packets(f), lock, w->status);
        f->settle_limit = now + (int)path_cycles_for(p, RETURN_LOCK_SYMBOLS);
        f->state = FALL_SETTLE;
      }
      break;
    case FALL_UP:
      if (return_settled(chan) || f->fell_again) {
        f->settle_limit = now + (int)path_cycles_for(p, RETURN_LOCK_SYMBOLS);
        f->state = FALL_SETTLE;
      }
      break;
    default:
      break;
  }
}

static void test_fsync_fall(int seed) {
  plan_t plans[2];
  dh_tx_cfg_t cfg;
  uint64_t draw = (7600 + 1000 * (uint64_t)seed) * 0x9E3779B97F4A7C15ull;
  return_draw = draw + 1;
  tb_sink_config(PATH_SINK_READY, 0);
  memset(fall_tally, 0, sizeof fall_tally);
  for (int c = 0; c < 2; c++) {
    double ppm = TWO_PPM_MAX * (2.0 * two_uniform(&draw) - 1);
    double carrier = TWO_CARRIER_MAX * (2.0 * two_uniform(&draw) - 1);
    plan_t plan = {DH_QAM256, 1, 6.92e6, 0, ppm, carrier, 6, 0, 0, 0};
    int pair = (2 * (seed - 1) + c) % FALL_PAIRS;
    plans[c] = plan;
    path_tx_config(&plans[c], 7700 + (uint64_t)c + 100 * (uint64_t)(seed - 1), &cfg);
    path_draw_phases(&cfg);
    return_start(c, &plans[c], &cfg, 0);
    memset(&fall_chan[c], 0, sizeof fall_chan[c]);
    fall_chan[c].hits = 1 + pair % 4;
    fall_chan[c].misses = 1 + pair / 4;
    printf("channel %d: 256-QAM at 6.92 MBaud, linear, %+.0f ppm, carrier %+.4f of the symbol rate, HITS %d, MISSES "
           "%d\n",
           c, ppm, carrier, fall_chan[c].hits, fall_chan[c].misses);
  }
  int locked = return_acquire(plans);
  for (int c = 0; c < 2; c++) {
    fall_chan_t *f = &fall_chan[c];
    f->state = (locked >> c) & 1 ? FALL_SETTLE : FALL_END;
    f->settle_limit = tb_cycle() + (int)path_cycles_for(&plans[c], RETURN_LOCK_SYMBOLS);
    if (f->state == FALL_END) continue;
    reg_write(DH_CH_FSYNC(c), DH_FIELD_PREP(DH_FSYNC_HITS, (unsigned)f->hits) |
                                  DH_FIELD_PREP(DH_FSYNC_MISSES, (unsigned)f->misses));
    dh_rx_set_sync(c, f->hits, f->misses);
    tb_allow_loss(c);
  }
  while (fall_chan[0].state != FALL_END || fall_chan[1].state != FALL_END) {
    return_wait();
    for (int c = 0; c < 2; c++)
      if (fall_chan[c].state != FALL_END) fall_step(c, &plans[c]);
  }

  int falls = 0, met = 0;
  for (int k = 0; k < FALL_PAIRS; k++)
    if (fall_tally[k][0]) {
      printf("FALL-TALLY hits=%d misses=%d falls=%d met=%d\n", 1 + k % 4, 1 + k / 4, fall_tally[k][0],
             fall_tally[k][1]);
      falls += fall_tally[k][0];
      met += fall_tally[k][1];
    }
  printf("FALL-SUMMARY %d falls, %d met the rule\n", falls, met);
  for (int c = 0; c < 2; c++)
    if ((locked >> c) & 1) path_seq_counters(c);
}

/* TEST LIST */
/* drift_two, drift_two_first, burst_two and fsync_fall, each with an
   optional @SEED */
static int two_run_name(const char *test) {
  return !strncmp(test, "drift_two", 9) || !strncmp(test, "burst_two", 9) || !strncmp(test, "fsync_fall", 10);
}

static int two_run_dispatch(const char *name) {
  const char *at = strchr(name, '@');
  size_t length = at ? (size_t)(at - name) : strlen(name);
  int seed = at ? atoi(at + 1) : 1;
  if (!two_run_name(name)) return 0;
  SW_CHECK(channels == 2, "test %s needs the two-channel build, this one has %d channels", name, channels);
  SW_CHECK(seed >= 1, "test %s: seed must be 1 or more", name);
  if (channels != 2 || seed < 1) return 1;
  if (length == 9 && !strncmp(name, "drift_two", 9))
    test_drift_two(seed, 0);
  else if (length == 15 && !strncmp(name, "drift_two_first", 15))
    test_drift_two(seed, 1);
  else if (length == 9 && !strncmp(name, "burst_two", 9))
    test_burst_two(seed);
  else if (length == 10 && !strncmp(name, "fsync_fall", 10))
    test_fsync_fall(seed);
  else
    SW_CHECK(0, "unknown test %s", name);
  return 1;
}
