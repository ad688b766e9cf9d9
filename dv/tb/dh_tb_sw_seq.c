/* SEQUENCER STEPS */
/* One run takes each channel through its own script of starts, stops,
   restarts, time limits and override hand-backs, so that together they make
   every one of the 17 state changes of the sequencer note. The probe in the
   testbench reports each change with the LOCK bits around it and each
   automatic request with its cause; software judges both against what it
   reads in LOCK, STATUS, ACTIVE_MODE and the counters. */
#define SEQ_IDLE 0
#define SEQ_AGC 1
#define SEQ_FREQ 2
#define SEQ_PHASE 3
#define SEQ_FRAME 4
#define SEQ_TRACK 5
#define SEQ_STATES 6
#define SEQ_LOG 64
#define SEQ_POLL_CYCLES 100
#define SEQ_SETTLE_CYCLES 40 /* from a CTRL or LOOPCTL write to the reads that judge it */
#define SEQ_ACT_CYCLES 8     /* from the write to the state change, APB setup and access included */
#define SEQ_FRAME_CYCLES (PLAN_COUNT * 48)
#define SEQ_CAUSE_ACQ_TIMEOUT 1
#define SEQ_PHASE_LIMIT 20000
#define SEQ_FRAME_LIMIT_BITS (60 * 1632)
#define SEQ_DRAIN_CYCLES 20000 /* after a stop, no packet of the channel may leave beyond this */
#define SEQ_LOOPCTL_FREQ 0x95u  /* OVERRIDE, timing and carrier loops closed, constant modulus */
#define SEQ_LOOPCTL_PHASE 0x9Fu /* OVERRIDE, both loops tracking, constant modulus */
#define SEQ_LOOPCTL_LMS 0xAFu   /* OVERRIDE, both loops tracking, LMS */
#define SEQ_LOCK_BITS 0x3Fu

static const char *const seq_state_name[SEQ_STATES] = {"IDLE", "AGC", "FREQ", "PHASE", "FRAME", "TRACK"};

/* PROBE */
typedef struct {
  int from, to, cycle;
  unsigned lock, lock_before, lock_two_before;
  int cause; /* of the automatic request that caused a change to AGC, -1 for none */
  int request_cycle;
} seq_step_t;

static int seq_probe_alive;
static seq_step_t seq_log[PLAN_COUNT][SEQ_LOG];
static int seq_logged[PLAN_COUNT];
static int seq_request_cause[PLAN_COUNT], seq_request_cycle[PLAN_COUNT];
static int seq_seen[SEQ_STATES][SEQ_STATES];
static int seq_judged[SEQ_STATES][SEQ_STATES];
static int seq_steps_total;

void dh_seq_probe_present(void) { seq_probe_alive = 1; }

void dh_seq_request(int chan, int cause, int cycle) {
  if (chan < 0 || chan >= PLAN_COUNT) return;
  seq_request_cause[chan] = cause;
  seq_request_cycle[chan] = cycle;
}

void dh_seq_step(int chan, int from, int to, int cycle, int lock, int lock_before, int lock_two_before) {
  if (chan < 0 || chan >= PLAN_COUNT) return;
  seq_steps_total++;
  if (from < SEQ_STATES && to < SEQ_STATES) seq_seen[from][to]++;
  if (seq_logged[chan] >= SEQ_LOG) return;
  seq_step_t *s = &seq_log[chan][seq_logged[chan]++];
  s->from = from;
  s->to = to;
  s->cycle = cycle;
  s->lock = (unsigned)lock & SEQ_LOCK_BITS;
  s->lock_before = (unsigned)lock_before & SEQ_LOCK_BITS;
  s->lock_two_before = (unsigned)lock_two_before & SEQ_LOCK_BITS;
  s->request_cycle = seq_request_cycle[chan];
  s->cause = to == SEQ_AGC && cycle - seq_request_cycle[chan] <= 4 && cycle > seq_request_cycle[chan]
                 ? seq_request_cause[chan]
                 : -1;
}

/* CHANNEL SCRIPTS */
enum {
  SCRIPT_NORMAL,      /* full acquisition, then a stop in TRACK */
  SCRIPT_STOPS,       /* a stop in AGC, FREQ, PHASE and FRAME */
  SCRIPT_RESTARTS,    /* software restarts in FREQ, FRAME (unless skipped) and TRACK, then lock */
  SCRIPT_PHASE_LIMIT, /* no EQ_DD and no frame lock: restart at the PHASE limit */
  SCRIPT_FRAME_LIMIT, /* no frame lock: restart at the FRAME limit */
  SCRIPT_AGC_TRACK,   /* frame lock under OVERRIDE from AGC, then OVERRIDE cleared */
  SCRIPT_FREQ_TRACK,  /* the same from FREQ */
  SCRIPT_PHASE_TRACK  /* frame lock in constant modulus, no EQ_DD */
};

static const char *const seq_script_name[PLAN_COUNT] = {"normal",      "stops",       "restarts",  "phase-limit",
                                                         "frame-limit", "agc-track",  "freq-track", "phase-track"};

typedef struct {
  int step;           /* position in the script */
  int mark;           /* cycle at which the present wait began */
  int log_mark;       /* first probe entry after the latest action */
  int acquisition_at; /* cycle of the latest change into AGC */
  int packets;        /* sink count at a stop */
  int handback_at;    /* cycle of the write that cleared OVERRIDE, -1 for none */
  int done;
  unsigned lock;
} seq_chan_t;

static seq_chan_t seq_chan[PLAN_COUNT];
static plan_t seq_plans[PLAN_COUNT];

static unsigned seq_state_of(unsigned lock) { return DH_FIELD_GET(lock, DH_LOCK_SEQ_STATE); }

static double seq_symbols_per_frame(int chan) {
  const plan_t *p = &seq_plans[chan];
  return floor(ldexp((double)plan_step(p), -21) / p->decim * 64) / 64;
}

static double seq_symbols(int chan, int from_cycle, int to_cycle) {
  const plan_t *p = &seq_plans[chan];
  return (to_cycle - from_cycle) * plan_exact_baud(p) * (1 + p->clock_ppm * 1e-6) / 384e6;
}

/* Latest probe entry of the channel from the mark on with the given change, or NULL */
static const seq_step_t *seq_find(int chan, int from, int to) {
  for (int i = seq_logged[chan] - 1; i >= seq_chan[chan].log_mark; i--)
    if (seq_log[chan][i].from == from && seq_log[chan][i].to == to) return &seq_log[chan][i];
  return NULL;
}

static void seq_mark(int chan) {
  seq_chan[chan].log_mark = seq_logged[chan];
  seq_chan[chan].mark = tb_cycle();
}

static void seq_start(int chan, int zero_map, unsigned enter_lms, uint64_t seed) {
  const plan_t *p = &seq_plans[chan];
  dh_tx_cfg_t tx_cfg;
  dh_rx_cfg_t rx_cfg = {p->order, 3, 3};
  uint64_t draw = seed * 0x9E3779B97F4A7C15ull;
  dh_tx_defaults(&tx_cfg);
  tx_cfg.order = p->order;
  tx_cfg.symbol_rate = plan_exact_baud(p);
  tx_cfg.clock_ppm = p->clock_ppm;
  tx_cfg.carrier_hz = p->carrier_fraction * tx_cfg.symbol_rate;
  tx_cfg.timing_phase = (double)(draw >> 40) / (double)(1u << 24);
  tx_cfg.carrier_phase = 2 * M_PI * (double)((draw >> 16) & 0xFFFFFF) / (double)(1u << 24);
  tx_cfg.rolloff = 0.15;
  tx_cfg.filter_slot = 0;
  tx_cfg.seed = seed;
  dh_tx_init(chan, &tx_cfg);
  if (!rx_started[chan]) dh_rx_init(chan, &rx_cfg);
  rx_started[chan] = 1;
  acq_probe_clear(chan);

  if (zero_map)
    for (int i = 0; i < (int)DH_MAP_ENTRIES; i++) reg_write(DH_CH_MAP(chan, i), 0u);
  else
    map_load(chan, p->order);
  reg_write(DH_CH_EQ_THRESH(chan), (DH_CH_EQ_THRESH_RESET & ~DH_EQ_THRESH_ENTER_LMS_MASK) |
                                       DH_FIELD_PREP(DH_EQ_THRESH_ENTER_LMS, enter_lms));
  reg_write(DH_CH_MODE(chan), DH_FIELD_PREP(DH_MODE_ORDER, p->order) |
                                  DH_FIELD_PREP(DH_MODE_DECIM, decim_code(p->decim)));
  reg_write(DH_CH_RATIO(chan), plan_step(p));
  seq_mark(chan);
  reg_write(DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK);
  tb_source_start(chan, p->jitter);
  tb_expect(chan, 1, 0);
  tb_allow_loss(chan);
}

/* A later software start of a stopped channel, with its mode and
   transmitter as they were */
static void seq_enable(int chan) {
  tb_restart_stream(chan);
  seq_mark(chan);
  reg_write(DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK);
}

/* STOP AND RESTART */
/* A stop must take the channel from the state it was read in to IDLE
   within a few cycles, with every LOCK bit clear, RUNNING clear, the falls
   of the bits that were set and no automatic restart. A software restart
   must do the same into AGC with RUNNING still set. */
static void seq_stop(int chan) {
  seq_mark(chan);
  reg_write(DH_CH_CTRL(chan), 0);
}

static void seq_restart(int chan) {
  tb_restart_stream(chan);
  seq_mark(chan);
  reg_write(DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK | DH_CTRL_RESTART_MASK);
}

static unsigned seq_falls(unsigned lock) { return acq_falls(lock); }

static void seq_judge_action(int chan, int from, int to, int automatic) {
  seq_chan_t *s = &seq_chan[chan];
  int failures = sw_failures;
  wait_cycles(SEQ_SETTLE_CYCLES);
  unsigned lock = reg_read(DH_CH_LOCK(chan)), status = reg_read(DH_CH_STATUS(chan));
  unsigned active = reg_read(DH_CH_ACTIVE_MODE(chan));
  reg_write(DH_CH_STATUS(chan), status);
  const seq_step_t *step = seq_find(chan, from, to);
  SW_CHECK(step != NULL, "channel %d (%s): no change from %s to %s after the %s", chan, seq_script_name[chan],
           seq_state_name[from], seq_state_name[to], to == SEQ_IDLE ? "stop" : "restart");
  if (step == NULL) return;
  SW_CHECK(automatic || (step->cycle >= s->mark && step->cycle <= s->mark + SEQ_ACT_CYCLES),
           "channel %d: %s to %s at cycle %d, %d cycles after the write", chan, seq_state_name[from],
           seq_state_name[to], step->cycle, step->cycle - s->mark);
  SW_CHECK(step->lock == 0, "channel %d: LOCK bits 0x%02x in the cycle of the change to %s", chan, step->lock,
           seq_state_name[to]);
  SW_CHECK(seq_state_of(lock) == (unsigned)to && (lock & (SEQ_LOCK_BITS | DH_LOCK_LOS_MASK)) == 0,
           "channel %d: LOCK 0x%03x after the change to %s", chan, lock, seq_state_name[to]);
  SW_CHECK(!!(active & DH_ACTIVE_MODE_RUNNING_MASK) == (to != SEQ_IDLE), "channel %d: ACTIVE_MODE 0x%08x after %s",
           chan, active, to == SEQ_IDLE ? "a stop" : "a restart");
  unsigned falls = seq_falls(step->lock_before);
  SW_CHECK((status & falls) == falls, "channel %d: STATUS 0x%08x lacks the falls 0x%08x of LOCK 0x%02x", chan,
           status, falls, step->lock_before);
  SW_CHECK(!!(status & DH_STATUS_AUTO_RESTART_MASK) == automatic && !(status & DH_STATUS_LOS_MASK),
           "channel %d: STATUS 0x%08x, AUTO_RESTART expected %s and LOS clear", chan, status,
           automatic ? "set" : "clear");
  if (!automatic) SW_CHECK(step->cause < 0, "channel %d: an automatic request came with the software write", chan);
  if (sw_failures == failures) seq_judged[from][to]++;
  printf("channel %d (%s): %s to %s at cycle %d, LOCK 0x%02x before, 0x%03x after, STATUS 0x%08x%s\n", chan,
         seq_script_name[chan], seq_state_name[from], seq_state_name[to], step->cycle, step->lock_before, lock,
         status, sw_failures == failures ? "" : " (check failed)");
  seq_mark(chan);
  s->acquisition_at = step->cycle;
}

/* A restart request at a time limit: cause ACQ_TIMEOUT, in the frame in
   which the timer reaches the limit counted from start_cycle */
static void seq_judge_limit(int chan, int from, int start_cycle, double limit) {
  const seq_step_t *step = seq_find(chan, from, SEQ_AGC);
  int frames = (int)ceil(limit / seq_symbols_per_frame(chan));
  int low = start_cycle + (frames - 1) * SEQ_FRAME_CYCLES - SEQ_ACT_CYCLES;
  int high = start_cycle + (frames + 1) * SEQ_FRAME_CYCLES + SEQ_ACT_CYCLES;
  int failures = sw_failures;
  SW_CHECK(step != NULL && step->cause == SEQ_CAUSE_ACQ_TIMEOUT,
           "channel %d: the change from %s to AGC came without an ACQ_TIMEOUT request (cause %d)", chan,
           seq_state_name[from], step ? step->cause : -2);
  if (step == NULL) return;
  SW_CHECK(step->request_cycle >= low && step->request_cycle <= high,
           "channel %d: %s limit request at cycle %d, %d frames after cycle %d, expected %d (cycles %d to %d)", chan,
           seq_state_name[from], step->request_cycle, (step->request_cycle - start_cycle) / SEQ_FRAME_CYCLES,
           start_cycle, frames, low, high);
  printf("channel %d (%s): %s limit of %.0f symbols, request %d cycles (%.1f frames) after cycle %d, expected "
         "frame %d\n",
         chan, seq_script_name[chan], seq_state_name[from], limit, step->request_cycle - start_cycle,
         (double)(step->request_cycle - start_cycle) / SEQ_FRAME_CYCLES, start_cycle, frames);
  seq_judge_action(chan, from, SEQ_AGC, 1);
  if (sw_failures != failures && seq_judged[from][SEQ_AGC] > 0) seq_judged[from][SEQ_AGC]--;
}

/* OVERRIDE */
/* Software runs the loops as the sequencer would, from the state held, to
   frame lock. Returns 1 once LOCK.FRAME is set and OVERRIDE is cleared. */
static int seq_override_step(int chan, unsigned lock, int force_lms) {
  unsigned want = SEQ_LOOPCTL_FREQ;
  if ((lock & DH_LOCK_TIMING_MASK) && (lock & DH_LOCK_CARRIER_MASK)) want = SEQ_LOOPCTL_PHASE;
  if ((lock & DH_LOCK_EQ_DD_MASK) || force_lms) want = SEQ_LOOPCTL_LMS;
  if (lock & DH_LOCK_FRAME_MASK) {
    seq_mark(chan);
    seq_chan[chan].handback_at = tb_cycle();
    reg_write(DH_CH_LOOPCTL(chan), 0);
    return 1;
  }
  if (reg_read(DH_CH_LOOPCTL(chan)) != want) reg_write(DH_CH_LOOPCTL(chan), want);
  return 0;
}

static void seq_judge_override(int chan, int from) {
  const seq_step_t *step = NULL;
  int failures = sw_failures;
  for (int waited = 0; waited < 4 * SEQ_FRAME_CYCLES && step == NULL; waited += SEQ_SETTLE_CYCLES) {
    wait_cycles(SEQ_SETTLE_CYCLES);
    step = seq_find(chan, from, SEQ_TRACK);
  }
  unsigned lock = reg_read(DH_CH_LOCK(chan)), status = reg_read(DH_CH_STATUS(chan));
  SW_CHECK(step != NULL, "channel %d: no change from %s to TRACK within %d cycles of clearing OVERRIDE", chan,
           seq_state_name[from], 4 * SEQ_FRAME_CYCLES);
  if (step == NULL) return;
  SW_CHECK(step->cycle >= seq_chan[chan].mark && step->cycle <= seq_chan[chan].mark + SEQ_ACT_CYCLES,
           "channel %d: %s to TRACK %d cycles after OVERRIDE was cleared", chan, seq_state_name[from],
           step->cycle - seq_chan[chan].mark);
  SW_CHECK(step->lock_before & DH_LOCK_FRAME_MASK, "channel %d: %s to TRACK without LOCK.FRAME (0x%02x)", chan,
           seq_state_name[from], step->lock_before);
  SW_CHECK(seq_state_of(lock) == SEQ_TRACK && (lock & DH_LOCK_FRAME_MASK), "channel %d: LOCK 0x%03x after OVERRIDE",
           chan, lock);
  SW_CHECK(!(status & DH_STATUS_AUTO_RESTART_MASK), "channel %d: STATUS 0x%08x shows a restart", chan, status);
  /* the state must have been held from the start to the hand-back */
  int held = 1;
  for (int i = 0; i < seq_logged[chan]; i++)
    if (seq_log[chan][i].cycle > seq_chan[chan].acquisition_at && seq_log[chan][i].cycle < step->cycle) held = 0;
  SW_CHECK(held, "channel %d: the state changed while OVERRIDE was set", chan);
  if (sw_failures == failures) seq_judged[from][SEQ_TRACK]++;
  printf("channel %d (%s): %s to TRACK %d cycles after OVERRIDE was cleared, LOCK 0x%02x before, 0x%03x after\n",
         chan, seq_script_name[chan], seq_state_name[from], step->cycle - seq_chan[chan].mark, step->lock_before,
         lock);
}

/* FORWARD CHANGES */
/* Every change in the log against the transition table: the LOCK bits of
   the cycle before give its condition (the upper row first), and the cycle
   before that must not, because a change comes in the cycle after its
   bits are first seen. A change to TRACK that follows an OVERRIDE hand-back
   is judged on the hand-back. Returns the failures. */
static int seq_judge_log(int chan) {
  int failures = sw_failures;
  for (int i = 0; i < seq_logged[chan]; i++) {
    const seq_step_t *s = &seq_log[chan][i];
    unsigned before = s->lock_before, two = s->lock_two_before;
    int entry_failures = sw_failures;
    int frame = !!(before & DH_LOCK_FRAME_MASK);
    int handback = s->to == SEQ_TRACK && seq_chan[chan].handback_at >= 0 &&
                   s->cycle >= seq_chan[chan].handback_at &&
                   s->cycle <= seq_chan[chan].handback_at + 4 * SEQ_FRAME_CYCLES;
    if (s->to == SEQ_IDLE || (s->to == SEQ_AGC && s->from != SEQ_AGC)) {
      SW_CHECK(s->lock == 0, "channel %d: %s to %s with LOCK bits 0x%02x", chan, seq_state_name[s->from],
               seq_state_name[s->to], s->lock);
      SW_CHECK(s->to == SEQ_IDLE || s->from != SEQ_IDLE || s->cause < 0,
               "channel %d: IDLE to AGC by an automatic request", chan);
      if (s->from == SEQ_IDLE && sw_failures == entry_failures) seq_judged[SEQ_IDLE][SEQ_AGC]++;
      continue;
    }
    switch (s->from * SEQ_STATES + s->to) {
      case SEQ_AGC * SEQ_STATES + SEQ_FREQ:
        SW_CHECK((before & DH_LOCK_AGC_MASK) && !frame && !(two & DH_LOCK_AGC_MASK),
                 "channel %d: AGC to FREQ with LOCK 0x%02x, 0x%02x the cycle before", chan, before, two);
        break;
      case SEQ_FREQ * SEQ_STATES + SEQ_PHASE: {
        unsigned both = DH_LOCK_TIMING_MASK | DH_LOCK_CARRIER_MASK;
        SW_CHECK((before & both) == both && !frame && (two & both) != both,
                 "channel %d: FREQ to PHASE with LOCK 0x%02x, 0x%02x the cycle before", chan, before, two);
        break;
      }
      case SEQ_PHASE * SEQ_STATES + SEQ_FRAME:
        SW_CHECK((before & DH_LOCK_EQ_DD_MASK) && !frame && !(two & DH_LOCK_EQ_DD_MASK),
                 "channel %d: PHASE to FRAME with LOCK 0x%02x, 0x%02x the cycle before", chan, before, two);
        break;
      case SEQ_AGC * SEQ_STATES + SEQ_TRACK:
      case SEQ_FREQ * SEQ_STATES + SEQ_TRACK:
      case SEQ_PHASE * SEQ_STATES + SEQ_TRACK:
      case SEQ_FRAME * SEQ_STATES + SEQ_TRACK:
        SW_CHECK(frame && (handback || !(two & DH_LOCK_FRAME_MASK)),
                 "channel %d: %s to TRACK with LOCK 0x%02x, 0x%02x the cycle before", chan, seq_state_name[s->from],
                 before, two);
        break;
      default:
        SW_CHECK(0, "channel %d: %s to %s is not a change of the transition table", chan, seq_state_name[s->from],
                 seq_state_name[s->to]);
    }
    if (sw_failures == entry_failures && s->to != SEQ_TRACK) seq_judged[s->from][s->to]++;
    if (sw_failures == entry_failures && s->to == SEQ_TRACK && !handback) seq_judged[s->from][s->to]++;
  }
  return sw_failures - failures;
}

/* SCRIPTS */
static void seq_script(int chan, unsigned lock) {
  seq_chan_t *s = &seq_chan[chan];
  unsigned state = seq_state_of(lock);
  int now = tb_cycle();
  s->lock = lock;
  switch (chan) {
    case SCRIPT_NORMAL:
      if (s->step == 0 && (lock & DH_LOCK_TS_MASK)) {
        s->step = 1;
        s->mark = now;
      } else if (s->step == 1 && now - s->mark > 100000) {
        seq_stop(chan);
        seq_judge_action(chan, (int)state, SEQ_IDLE, 0);
        s->step = 2;
      } else if (s->step == 2 && now - s->mark > SEQ_DRAIN_CYCLES) {
        s->packets = tb_packets(chan);
        s->step = 3;
      } else if (s->step == 3 && now - s->mark > 3 * SEQ_DRAIN_CYCLES) {
        SW_CHECK(tb_packets(chan) == s->packets, "channel %d: %d packets left between %d and %d cycles after the stop",
                 chan, tb_packets(chan) - s->packets, SEQ_DRAIN_CYCLES, 3 * SEQ_DRAIN_CYCLES);
        s->done = 1;
      }
      break;

    case SCRIPT_STOPS: {
      static const unsigned stop_in[4] = {SEQ_AGC, SEQ_FREQ, SEQ_PHASE, SEQ_FRAME};
      if (s->step < 4 && state == stop_in[s->step]) {
        seq_stop(chan);
        seq_judge_action(chan, (int)state, SEQ_IDLE, 0);
        s->step++;
        wait_cycles(2000);
        if (s->step < 4) {
          /* PHASE is held open by an unreachable ENTER_LMS, so it lasts until frame lock in constant modulus */
          reg_write(DH_CH_EQ_THRESH(chan), s->step == 2 ? DH_CH_EQ_THRESH_RESET & ~DH_EQ_THRESH_ENTER_LMS_MASK
                                                          : DH_CH_EQ_THRESH_RESET);
          seq_enable(chan);
        } else {
          s->done = 1;
        }
      }
      break;
    }

    case SCRIPT_RESTARTS: {
      static const unsigned restart_in[3] = {SEQ_FREQ, SEQ_FRAME, SEQ_TRACK};
      /* an acquisition whose frame lock comes in FREQ or PHASE skips FRAME,
         so its FRAME restart gives way to the TRACK one (channel 4 judges
         FRAME to AGC) */
      if (s->step == 1 && state == SEQ_TRACK) {
        printf("channel %d (%s): FRAME skipped by frame lock before EQ_DD, LOCK 0x%03x\n", chan, seq_script_name[chan],
               lock);
        s->step = 2;
      }
      if (s->step < 3 && state == restart_in[s->step] && (s->step < 2 || (lock & DH_LOCK_TS_MASK))) {
        seq_restart(chan);
        seq_judge_action(chan, (int)state, SEQ_AGC, 0);
        s->step++;
      } else if (s->step == 3 && (lock & DH_LOCK_TS_MASK)) {
        double symbols = seq_symbols(chan, s->acquisition_at, now);
        SW_CHECK(symbols <= ACQ_LOCK_SYMBOLS, "channel %d: LOCK.TS %.0f symbols after the last restart", chan,
                 symbols);
        printf("channel %d (%s): LOCK.TS within %.0f symbols of the third restart\n", chan, seq_script_name[chan],
               symbols);
        s->done = 1;
      }
      break;
    }

    case SCRIPT_PHASE_LIMIT: {
      const seq_step_t *step = seq_find(chan, SEQ_PHASE, SEQ_AGC);
      const seq_step_t *entry = seq_find(chan, SEQ_IDLE, SEQ_AGC);
      if (s->step == 0 && step != NULL) {
        seq_judge_limit(chan, SEQ_PHASE, entry ? entry->cycle : s->mark, SEQ_PHASE_LIMIT);
        s->step = 1;
      } else if (s->step == 0 && seq_find(chan, SEQ_FREQ, SEQ_AGC) != NULL) {
        SW_CHECK(0, "channel %d: restarted in FREQ before it reached PHASE", chan);
        s->step = 1;
      } else if (s->step == 1) {
        seq_stop(chan);
        s->done = 1;
      }
      break;
    }

    case SCRIPT_FRAME_LIMIT: {
      const seq_step_t *entry = seq_find(chan, SEQ_PHASE, SEQ_FRAME);
      if (s->step == 0 && entry != NULL && seq_find(chan, SEQ_FRAME, SEQ_AGC) != NULL) {
        double limit = (double)SEQ_FRAME_LIMIT_BITS / (4 + seq_plans[chan].order);
        seq_judge_limit(chan, SEQ_FRAME, entry->cycle, limit);
        s->step = 1;
      } else if (s->step == 0 && seq_find(chan, SEQ_FRAME, SEQ_TRACK) != NULL) {
        SW_CHECK(0, "channel %d: frame lock with an empty constellation map", chan);
        s->step = 1;
      } else if (s->step == 1) {
        seq_stop(chan);
        s->done = 1;
      }
      break;
    }

    case SCRIPT_AGC_TRACK:
    case SCRIPT_FREQ_TRACK: {
      unsigned from = chan == SCRIPT_AGC_TRACK ? SEQ_AGC : SEQ_FREQ;
      if (s->step == 0 && state == from) {
        s->acquisition_at = now;
        reg_write(DH_CH_LOOPCTL(chan), SEQ_LOOPCTL_FREQ);
        s->step = 1;
      } else if (s->step == 0 && state > from) {
        SW_CHECK(0, "channel %d: passed %s before OVERRIDE was set", chan, seq_state_name[from]);
        s->done = 1;
      } else if (s->step == 1) {
        SW_CHECK(state == from, "channel %d: state %s under OVERRIDE set in %s", chan,
                 state < SEQ_STATES ? seq_state_name[state] : "?", seq_state_name[from]);
        if (state != from) {
          s->done = 1;
        } else if (seq_override_step(chan, lock, 0)) {
          seq_judge_override(chan, (int)from);
          s->step = 2;
          s->mark = now;
        }
      } else if (s->step == 2 && (lock & DH_LOCK_TS_MASK)) {
        s->step = 3;
        s->mark = now;
      } else if (s->step == 3 && now - s->mark > 20000) {
        unsigned status = reg_read(DH_CH_STATUS(chan));
        SW_CHECK(state == SEQ_TRACK && !(status & DH_STATUS_AUTO_RESTART_MASK),
                 "channel %d: LOCK 0x%03x, STATUS 0x%08x after the hand-back", chan, lock, status);
        seq_stop(chan);
        s->done = 1;
      }
      break;
    }

    case SCRIPT_PHASE_TRACK: {
      /* frame lock in constant modulus if it comes within 3,000 symbols of
         PHASE, else LMS under OVERRIDE with ENTER_LMS back at its reset
         value, so EQ_DD can rise and hold LMS after the hand-back */
      const seq_step_t *step = seq_find(chan, SEQ_PHASE, SEQ_TRACK);
      if (s->step == 0 && state == SEQ_PHASE) {
        s->step = 1;
        s->mark = now;
      } else if (s->step == 0 && state > SEQ_PHASE) {
        SW_CHECK(0, "channel %d: passed PHASE to %s with ENTER_LMS at 0", chan, seq_state_name[state]);
        s->done = 1;
      } else if (s->step == 1 && step != NULL) {
        int failures = sw_failures;
        SW_CHECK((step->lock_before & DH_LOCK_FRAME_MASK) && !(step->lock_before & DH_LOCK_EQ_DD_MASK),
                 "channel %d: PHASE to TRACK with LOCK 0x%02x, expected FRAME without EQ_DD", chan,
                 step->lock_before);
        if (sw_failures == failures) seq_judged[SEQ_PHASE][SEQ_TRACK]++;
        printf("channel %d (%s): PHASE to TRACK in constant modulus at cycle %d with LOCK 0x%02x before\n", chan,
               seq_script_name[chan], step->cycle, step->lock_before);
        s->step = 3;
      } else if (s->step == 1 && state == SEQ_PHASE && seq_symbols(chan, s->mark, now) > 3000) {
        printf("channel %d (%s): no frame lock in constant modulus within 3,000 symbols of PHASE, LMS under "
               "OVERRIDE\n",
               chan, seq_script_name[chan]);
        s->acquisition_at = now;
        reg_write(DH_CH_EQ_THRESH(chan), DH_CH_EQ_THRESH_RESET);
        reg_write(DH_CH_LOOPCTL(chan), SEQ_LOOPCTL_LMS);
        s->step = 2;
      } else if (s->step == 1 && state != SEQ_PHASE) {
        SW_CHECK(0, "channel %d: left PHASE for %s", chan, seq_state_name[state]);
        s->done = 1;
      } else if (s->step == 2) {
        SW_CHECK(state == SEQ_PHASE, "channel %d: state %s under OVERRIDE set in PHASE", chan,
                 state < SEQ_STATES ? seq_state_name[state] : "?");
        if (state != SEQ_PHASE) {
          s->done = 1;
        } else if (seq_override_step(chan, lock, 1)) {
          seq_judge_override(chan, SEQ_PHASE);
          s->step = 4;
        }
      } else if (s->step == 3 && seq_symbols(chan, seq_chan[chan].acquisition_at, now) > SEQ_PHASE_LIMIT + 5000) {
        unsigned status = reg_read(DH_CH_STATUS(chan));
        SW_CHECK(state == SEQ_TRACK && (lock & DH_LOCK_TS_MASK) && !(lock & DH_LOCK_EQ_DD_MASK) &&
                     !(status & DH_STATUS_AUTO_RESTART_MASK),
                 "channel %d: LOCK 0x%03x, STATUS 0x%08x past the PHASE limit in constant modulus", chan, lock,
                 status);
        printf("channel %d (%s): LOCK 0x%03x, STATUS 0x%08x %.0f symbols from the start\n", chan,
               seq_script_name[chan], lock, status, seq_symbols(chan, seq_chan[chan].acquisition_at, now));
        seq_stop(chan);
        s->done = 1;
      } else if (s->step == 4 && (lock & DH_LOCK_TS_MASK)) {
        s->step = 5;
        s->mark = now;
      } else if (s->step == 5 && now - s->mark > 20000) {
        unsigned status = reg_read(DH_CH_STATUS(chan));
        SW_CHECK(state == SEQ_TRACK && !(status & DH_STATUS_AUTO_RESTART_MASK),
                 "channel %d: LOCK 0x%03x, STATUS 0x%08x after the hand-back", chan, lock, status);
        seq_stop(chan);
        s->done = 1;
      }
      break;
    }
  }
}

static void test_seq_steps(long cycles) {
  static const double ppm[PLAN_COUNT] = {4000, -4000, 2500, -2500, 3000, -3000, 1000, -1000};
  static const double carrier[PLAN_COUNT] = {0.10, -0.10, 0.06, -0.06, 0.12, -0.12, 0.03, -0.03};
  int end = tb_cycle() + (int)cycles;
  SW_CHECK(seq_probe_alive, "the sequencer probe is not in this build");
  if (!seq_probe_alive) return;
  tb_sink_config(80, 0);
  acq_flush_on_restart = 1;
  for (int c = 0; c < PLAN_COUNT; c++) {
    plan_t plan = {DH_QAM256, 1, 6.92e6, 0, ppm[c], carrier[c], 6, 0, 0, 0};
    seq_plans[c] = plan;
    memset(&seq_chan[c], 0, sizeof seq_chan[c]);
    seq_chan[c].handback_at = -1;
    seq_request_cycle[c] = -100;
  }
  for (int c = 0; c < PLAN_COUNT; c++) {
    int zero_map = c == SCRIPT_PHASE_LIMIT || c == SCRIPT_FRAME_LIMIT;
    int open_phase = c == SCRIPT_PHASE_LIMIT || c == SCRIPT_PHASE_TRACK;
    seq_start(c, zero_map, open_phase ? 0 : DH_FIELD_GET(DH_CH_EQ_THRESH_RESET, DH_EQ_THRESH_ENTER_LMS),
              7300 + (uint64_t)c);
    seq_chan[c].acquisition_at = tb_cycle();
  }

  for (;;) {
    int pending = 0;
    for (int c = 0; c < PLAN_COUNT; c++) {
      if (seq_chan[c].done) continue;
      seq_script(c, reg_read(DH_CH_LOCK(c)));
      pending |= !seq_chan[c].done;
    }
    if (!pending || tb_cycle() > end) break;
    wait_cycles(SEQ_POLL_CYCLES);
  }
  wait_cycles(SEQ_SETTLE_CYCLES);

  /* COUNTERS AND VERDICT */
  for (int c = 0; c < PLAN_COUNT; c++) {
    SW_CHECK(seq_chan[c].done, "channel %d (%s): script ended at step %d, LOCK 0x%03x", c, seq_script_name[c],
             seq_chan[c].step, seq_chan[c].lock);
    reg_write(DH_SNAPSHOT, DH_FIELD_PREP(DH_SNAPSHOT_CHANNEL, c));
    unsigned sent = reg_read(DH_CH_CNT_PKTS_SENT(c));
    SW_CHECK(sent == (unsigned)tb_packets(c), "channel %d: CNT_PKTS_SENT %u against %d packets at the sink", c, sent,
             tb_packets(c));
    int wrong = seq_judge_log(c);
    printf("channel %d (%s): %d state changes, %d against the transition table, %u packets\n", c, seq_script_name[c],
           seq_logged[c], wrong, sent);
    for (int i = 0; i < seq_logged[c]; i++)
      printf("  cycle %9d  %-5s to %-5s  LOCK 0x%02x 0x%02x 0x%02x  cause %d\n", seq_log[c][i].cycle,
             seq_state_name[seq_log[c][i].from], seq_state_name[seq_log[c][i].to], seq_log[c][i].lock_two_before,
             seq_log[c][i].lock_before, seq_log[c][i].lock, seq_log[c][i].cause);
  }

  int reached = 0, judged = 0;
  printf("SEQ-STEPS from  to     seen  judged\n");
  for (int from = 0; from < SEQ_STATES; from++)
    for (int to = 0; to < SEQ_STATES; to++) {
      int table = (from == SEQ_IDLE && to == SEQ_AGC) || (from != SEQ_IDLE && to == SEQ_IDLE) ||
                  (from > SEQ_AGC && to == SEQ_AGC) || (from < SEQ_TRACK && from > SEQ_IDLE && to == SEQ_TRACK) ||
                  (from > SEQ_IDLE && from < SEQ_FRAME && to == from + 1);
      if (!table && !seq_seen[from][to]) continue;
      printf("SEQ-STEP %-5s %-5s %5d %5d%s\n", seq_state_name[from], seq_state_name[to], seq_seen[from][to],
             seq_judged[from][to], table ? "" : "  not in the table");
      reached += table && seq_seen[from][to] > 0;
      judged += table && seq_judged[from][to] > 0;
      SW_CHECK(table, "%s to %s is not a state change of the sequencer note", seq_state_name[from],
               seq_state_name[to]);
      SW_CHECK(!table || seq_judged[from][to] > 0, "%s to %s was not reached and judged", seq_state_name[from],
               seq_state_name[to]);
    }
  printf("SEQ-STEPS reached %d of 17, judged %d of 17, %d changes in all\n", reached, judged, seq_steps_total);
}

static int seq_dispatch(const char *name, long cycles) {
  if (strcmp(name, "seq_steps")) return 0;
  test_seq_steps(cycles);
  return 1;
}
