/* LOCK DETECTORS OVER MIXED ORDERS */
/* Every acquisition draws its own order (32- to 256-QAM) and its offsets,
   small (within 300 ppm and 2% of the symbol rate) or at the corners of
   +-4,000 ppm and +-10%, on a clean noiseless channel at 6.92 MBaud and
   roll-off 0.15. Each starts with CTRL.ENABLE and ends a few packets after
   LOCK.TS, or at the lock time, and the channel is then stopped and started
   again with a new draw while acquisitions remain. Software reads STATUS
   and LOCK every 100 to 300 cycles. The sequencer, equalizer and derotator
   notes hold LOCK.CARRIER and LOCK.EQ_DD to below 10^-9 false locks per
   acquisition, so every rise that falls again before LOCK.TS fails the run,
   also where an automatic restart clears it, and so does every fall while
   LOCK.TS holds. A LOCK.FRAME rise that falls again before LOCK.TS, and a
   restart that ends no such rise, are printed and counted but not judged,
   because no note states a rate for them. Every such event prints a
   LOCKMIX-EVENT line with the state before and after. The 256-QAM run
   draws its offsets in the same way at 256-QAM alone, with MIX_ACQ_256
   acquisitions on the two-channel build. */
#define MIX_SEED 6100
#define MIX_SEED_256 6500
#define MIX_ACQ_EIGHT 8 /* acquisitions of a run on the eight-channel build */
#define MIX_ACQ_TWO 6 /* and on the two-channel build */
#define MIX_POLL_MIN 100
#define MIX_POLL_MAX 300
#define MIX_SMALL_PPM 300.0
#define MIX_SMALL_CARRIER 0.02
#define MIX_LARGE_PPM 4000.0
#define MIX_LARGE_CARRIER 0.10
#define MIX_TAIL_PACKETS 4 /* packets after LOCK.TS that end an acquisition */
#define MIX_TAIL_SYMBOLS 4000.0 /* allowed for them */
#define MIX_DRAIN_SYMBOLS 600.0 /* from the stop to the next start */
#define MIX_START_GAP_SYMBOLS 540.0 /* largest delay of a channel's first start */
#define MIX_ORDERS 4 /* 32- to 256-QAM */
#define MIX_ACQ_256 12 /* acquisitions of the 256-QAM run */

enum { MIX_IDLE, MIX_WAITING, MIX_ACQUIRING, MIX_TAIL, MIX_DRAINING, MIX_DONE };

typedef struct {
  int state;
  int at; /* cycle of the next step while waiting or draining */
  int acquisition; /* number of the acquisition in the run, from 1 */
  plan_t plan;
  int large;
  int start;
  double symbols_per_cycle;
  unsigned lock; /* last LOCK read */
  unsigned pending; /* CARRIER and EQ_DD risen in this acquisition and not fallen */
  int ts_cycle; /* poll that first saw LOCK.TS, -1 before */
  int packets_at_ts;
  int false_locks[2]; /* CARRIER, EQ_DD */
  int restart_falls[2];
  int frame_pending;
  int frame_lost; /* LOCK.FRAME rises that fell before LOCK.TS */
  int unlocks;
  int restarts;
  int last_read;
} mix_chan_t;

typedef struct {
  int acquisitions;
  int false_locks[2];
  int restart_falls[2];
  int frame_lost;
  int unlocks;
  int locked, in_time;
  double lock_min, lock_max, lock_sum;
  int restarts;
} mix_count_t;

static mix_chan_t mix_chan[PLAN_COUNT];
static int mix_gap_max; /* largest interval between two STATUS reads of one acquisition */
static double mix_gap_sum;
static long mix_gaps;
static mix_count_t mix_count[MIX_ORDERS + 1]; /* per order, then the total */
static const unsigned mix_bit[2] = {DH_LOCK_CARRIER_MASK, DH_LOCK_EQ_DD_MASK};
static const unsigned mix_rise[2] = {DH_STATUS_CARRIER_LOCK_RISE_MASK, DH_STATUS_EQ_DD_RISE_MASK};
static const unsigned mix_fall[2] = {DH_STATUS_CARRIER_LOCK_FALL_MASK, DH_STATUS_EQ_DD_FALL_MASK};
static const char *const mix_name[2] = {"CARRIER", "EQ_DD"};
static int mix_only_256; /* every acquisition at 256-QAM */

static const char *mix_state(unsigned lock) {
  static const char *const names[8] = {"IDLE", "AGC", "FREQ", "PHASE", "FRAME", "TRACK", "6", "7"};
  return names[DH_FIELD_GET(lock, DH_LOCK_SEQ_STATE) & 7];
}

/* A smaller build takes each channel's samples more often, one every
   3 x NUM_CHANNELS cycles. */
static double mix_cycle_rate(void) { return 384e6 * channels / PLAN_COUNT; }

static int mix_cycles(double symbols) { return (int)(symbols * mix_cycle_rate() / 6.92e6); }

static double mix_symbols(int chan) { return (tb_cycle() - mix_chan[chan].start) * mix_chan[chan].symbols_per_cycle; }

static double mix_uniform(uint64_t *draw, double low, double high) {
  return low + (high - low) * (double)(splitmix(draw) >> 11) * (1.0 / 9007199254740992.0);
}

static void mix_draw(uint64_t *draw, mix_chan_t *m) {
  static const int orders[MIX_ORDERS] = {DH_QAM32, DH_QAM64, DH_QAM128, DH_QAM256};
  plan_t plan = {orders[splitmix(draw) % MIX_ORDERS], 1, 6.92e6, 0, 0, 0, 6, 0, 0, 0};
  if (mix_only_256) plan.order = DH_QAM256;
  m->large = splitmix(draw) & 1;
  if (m->large) {
    plan.clock_ppm = splitmix(draw) & 1 ? MIX_LARGE_PPM : -MIX_LARGE_PPM;
    plan.carrier_fraction = splitmix(draw) & 1 ? MIX_LARGE_CARRIER : -MIX_LARGE_CARRIER;
  } else {
    plan.clock_ppm = round(mix_uniform(draw, -MIX_SMALL_PPM, MIX_SMALL_PPM));
    plan.carrier_fraction = round(10000 * mix_uniform(draw, -MIX_SMALL_CARRIER, MIX_SMALL_CARRIER)) / 10000;
  }
  m->plan = plan;
}

static void mix_start(int chan, uint64_t *draw, int acquisition) {
  mix_chan_t *m = &mix_chan[chan];
  int first = m->acquisition == 0;
  mix_draw(draw, m);
  m->acquisition = acquisition;

  /* the old stream has drained, so the model and the scoreboard start afresh */
  if (!first) {
    dh_rx_retune(chan, m->plan.order);
    tb_restart_stream(chan);
    dh_rx_flush(chan);
  }
  reg_write(DH_CH_STATUS(chan), DH_STATUS_ALL_MASK);
  acq_start(chan, &m->plan,
            (mix_only_256 ? MIX_SEED_256 : MIX_SEED) + 1000 * (uint64_t)(acq_run_seed - 1) + 16 * (uint64_t)acquisition +
                (uint64_t)chan);

  m->state = MIX_ACQUIRING;
  m->start = acq_chan[chan].enabled;
  m->symbols_per_cycle = plan_exact_baud(&m->plan) * (1 + m->plan.clock_ppm * 1e-6) / mix_cycle_rate();
  m->lock = 0;
  m->pending = 0;
  m->ts_cycle = -1;
  m->packets_at_ts = tb_packets(chan);
  memset(m->false_locks, 0, sizeof m->false_locks);
  memset(m->restart_falls, 0, sizeof m->restart_falls);
  m->frame_pending = 0;
  m->frame_lost = 0;
  m->unlocks = 0;
  m->restarts = 0;
  m->last_read = 0;
  printf("channel %d: acquisition %d, %d-QAM at %+.0f ppm and %+.2f%% (%s offsets), started at cycle %d\n", chan,
         acquisition, 1 << dh_qam_bits(m->plan.order), m->plan.clock_ppm, 100 * m->plan.carrier_fraction,
         m->large ? "large" : "small", m->start);
}

/* One acquisition's counts into its order's row and the total. */
static void mix_close(int chan) {
  mix_chan_t *m = &mix_chan[chan];
  double took = m->ts_cycle >= 0 ? (m->ts_cycle - m->start) * m->symbols_per_cycle : -1;
  int rows[2] = {m->plan.order - DH_QAM32, MIX_ORDERS};
  for (int r = 0; r < 2; r++) {
    mix_count_t *n = &mix_count[rows[r]];
    n->acquisitions++;
    n->restarts += m->restarts;
    n->unlocks += m->unlocks;
    n->frame_lost += m->frame_lost;
    for (int i = 0; i < 2; i++) {
      n->false_locks[i] += m->false_locks[i];
      n->restart_falls[i] += m->restart_falls[i];
    }
    if (took < 0) continue;
    if (n->locked == 0 || took < n->lock_min) n->lock_min = took;
    if (n->locked == 0 || took > n->lock_max) n->lock_max = took;
    n->locked++;
    n->in_time += took <= ACQ_LOCK_SYMBOLS;
    n->lock_sum += took;
  }
  printf("LOCKMIX-ACQ seed=%d chan=%d acquisition=%d order=%d ppm=%+.0f carrier=%+.2f%% ts_lock=%.0f "
         "automatic_restarts=%d carrier_false=%d eq_false=%d carrier_restart_falls=%d eq_restart_falls=%d "
         "unlocks=%d packets=%d frame_lost=%d\n",
         acq_run_seed, chan, m->acquisition, 1 << dh_qam_bits(m->plan.order), m->plan.clock_ppm,
         100 * m->plan.carrier_fraction, took, m->restarts, m->false_locks[0], m->false_locks[1],
         m->restart_falls[0], m->restart_falls[1], m->unlocks, tb_packets(chan) - m->packets_at_ts, m->frame_lost);
  SW_CHECK(took >= 0 && took <= ACQ_LOCK_SYMBOLS,
           "channel %d: acquisition %d, %d-QAM at %+.0f ppm and %+.2f%%: no LOCK.TS within %.0f symbols, LOCK 0x%03x",
           chan, m->acquisition, 1 << dh_qam_bits(m->plan.order), m->plan.clock_ppm, 100 * m->plan.carrier_fraction,
           ACQ_LOCK_SYMBOLS, m->lock);
}

static void mix_event(int chan, const char *bit, unsigned before, unsigned after, int judged) {
  mix_chan_t *m = &mix_chan[chan];
  printf("LOCKMIX-EVENT seed=%d channels=%d chan=%d acquisition=%d order=%d ppm=%+.0f carrier=%+.2f%% bit=%s "
         "lock_before=0x%03x lock_after=0x%03x state_before=%s state_after=%s symbols=%.0f judged=%d\n",
         acq_run_seed, channels, chan, m->acquisition, 1 << dh_qam_bits(m->plan.order), m->plan.clock_ppm,
         100 * m->plan.carrier_fraction, bit, before, after, mix_state(before), mix_state(after), mix_symbols(chan),
         judged);
}

/* Reads STATUS, then LOCK, so the LOCK read holds every event that the
   STATUS read reported. The poll interval is shorter than the 16 posts
   of a CARRIER fall and the 4 of an EQ_DD fall, so a bit makes at most
   one rise and one fall between two polls. A fall read with the LOCK.TS
   rise came before it or with it, and counts as a false lock. */
static void mix_poll(int chan) {
  mix_chan_t *m = &mix_chan[chan];
  unsigned status = reg_read(DH_CH_STATUS(chan));
  unsigned lock = reg_read(DH_CH_LOCK(chan));
  if (status) reg_write(DH_CH_STATUS(chan), status);
  int locked = m->ts_cycle >= 0;
  const plan_t *p = &m->plan;
  if (m->last_read > 0) {
    int gap = tb_cycle() - m->last_read;
    if (gap > mix_gap_max) mix_gap_max = gap;
    mix_gap_sum += gap;
    mix_gaps++;
  }
  m->last_read = tb_cycle();

  /* A rise read with the restart came before it, since a restarted channel
     starts from AGC. */
  if (status & DH_STATUS_AUTO_RESTART_MASK) {
    m->restarts++;
    printf("channel %d: automatic restart at %.0f symbols, LOCK 0x%03x before, STATUS 0x%08x\n", chan,
           mix_symbols(chan), m->lock, status);
    for (int i = 0; i < 2 && !locked; i++) {
      if (!((m->pending & mix_bit[i]) || (status & mix_rise[i]))) continue;
      m->restart_falls[i]++;
      mix_event(chan, mix_name[i], m->lock, lock, 1);
      SW_CHECK(0,
               "channel %d: acquisition %d, %d-QAM at %+.0f ppm and %+.2f%%: LOCK.%s rose and fell again before "
               "LOCK.TS at an automatic restart, LOCK 0x%03x before and 0x%03x after, at %.0f symbols",
               chan, m->acquisition, 1 << dh_qam_bits(p->order), p->clock_ppm, 100 * p->carrier_fraction, mix_name[i],
               m->lock, lock, mix_symbols(chan));
    }
    m->pending = 0;
  }

  for (int i = 0; i < 2 && !locked; i++) {
    int rose = (status & mix_rise[i]) != 0, fell = (status & mix_fall[i]) != 0;
    if (status & DH_STATUS_AUTO_RESTART_MASK) break;
    if (fell && ((m->pending & mix_bit[i]) || rose)) {
      m->false_locks[i]++;
      mix_event(chan, mix_name[i], m->lock, lock, 1);
      SW_CHECK(0,
               "channel %d: acquisition %d, %d-QAM at %+.0f ppm and %+.2f%%: LOCK.%s rose and fell again before "
               "LOCK.TS, LOCK 0x%03x before and 0x%03x after, at %.0f symbols",
               chan, m->acquisition, 1 << dh_qam_bits(p->order), p->clock_ppm, 100 * p->carrier_fraction, mix_name[i],
               m->lock, lock, mix_symbols(chan));
    }
    if (rose || fell) m->pending = (m->pending & ~mix_bit[i]) | (rose && !fell ? mix_bit[i] : lock & mix_bit[i]);
  }

  /* frame lock lost before LOCK.TS, counted only */
  if (!locked && !(status & DH_STATUS_AUTO_RESTART_MASK)) {
    int rose = (status & DH_STATUS_FRAME_LOCK_RISE_MASK) != 0, fell = (status & DH_STATUS_FRAME_LOCK_FALL_MASK) != 0;
    if (fell && (m->frame_pending || rose)) {
      m->frame_lost++;
      mix_event(chan, "FRAME", m->lock, lock, 0);
      printf("channel %d: acquisition %d, %d-QAM at %+.0f ppm and %+.2f%%: LOCK.FRAME rose and fell again before "
             "LOCK.TS, LOCK 0x%03x before and 0x%03x after, at %.0f symbols\n",
             chan, m->acquisition, 1 << dh_qam_bits(p->order), p->clock_ppm, 100 * p->carrier_fraction, m->lock, lock,
             mix_symbols(chan));
    }
    if (rose || fell) m->frame_pending = rose && !fell ? 1 : (lock & DH_LOCK_FRAME_MASK) != 0;
  }
  if (status & DH_STATUS_AUTO_RESTART_MASK) m->frame_pending = 0;

  /* every lock bit stays up once LOCK.TS has been read */
  unsigned falls = DH_STATUS_CARRIER_LOCK_FALL_MASK | DH_STATUS_EQ_DD_FALL_MASK | DH_STATUS_TIMING_LOCK_FALL_MASK |
                   DH_STATUS_FRAME_LOCK_FALL_MASK | DH_STATUS_TS_LOCK_FALL_MASK | DH_STATUS_AUTO_RESTART_MASK;
  if (locked && (status & falls)) {
    m->unlocks++;
    SW_CHECK(0,
             "channel %d: acquisition %d, %d-QAM at %+.0f ppm and %+.2f%%: lock fall while LOCK.TS held, STATUS "
             "0x%08x, LOCK 0x%03x before and 0x%03x after, at %.0f symbols",
             chan, m->acquisition, 1 << dh_qam_bits(p->order), p->clock_ppm, 100 * p->carrier_fraction, status,
             m->lock, lock, mix_symbols(chan));
  }

  if (lock != m->lock || (status & ~DH_STATUS_AUTO_RESTART_MASK))
    printf("channel %d: %8.0f symbols  LOCK 0x%03x  STATUS 0x%08x\n", chan, mix_symbols(chan), lock, status);

  if (!locked && ((lock & DH_LOCK_TS_MASK) || (status & DH_STATUS_TS_LOCK_RISE_MASK))) {
    m->ts_cycle = tb_cycle();
    m->packets_at_ts = tb_packets(chan);
    m->state = MIX_TAIL;
    printf("channel %d: LOCK.TS at %.0f symbols, LOCK 0x%03x, %d automatic restarts\n", chan, mix_symbols(chan), lock,
           m->restarts);
  }
  m->lock = lock;
}

static void mix_stop(int chan) {
  mix_chan_t *m = &mix_chan[chan];
  tb_source_stop(chan);
  reg_write(DH_CH_CTRL(chan), 0);
  acq_chan[chan].running = 0;
  mix_close(chan);
  m->state = MIX_DRAINING;
  m->at = tb_cycle() + mix_cycles(MIX_DRAIN_SYMBOLS);
}

static void mix_table(void) {
  printf("LOCKMIX seed %d on %d channels: order, acquisitions, LOCK.CARRIER and LOCK.EQ_DD rises that fell before "
         "LOCK.TS, rises ended by an automatic restart, falls while LOCK.TS held, acquisitions that reached LOCK.TS "
         "(within %.0f symbols) and their symbols, automatic restarts, LOCK.FRAME rises that fell before LOCK.TS\n",
         acq_run_seed, channels, ACQ_LOCK_SYMBOLS);
  for (int r = 0; r <= MIX_ORDERS; r++) {
    mix_count_t *n = &mix_count[r];
    char order[8];
    if (r < MIX_ORDERS)
      snprintf(order, sizeof order, "%d", 32 << r);
    else
      snprintf(order, sizeof order, "all");
    printf("LOCKMIX-ORDER seed=%d channels=%d order=%s acquisitions=%d carrier_false=%d eq_false=%d "
           "carrier_restart_falls=%d eq_restart_falls=%d unlocks=%d ts=%d ts_in_time=%d ts_min=%.0f ts_mean=%.0f "
           "ts_max=%.0f restarts=%d frame_lost=%d\n",
           acq_run_seed, channels, order, n->acquisitions, n->false_locks[0], n->false_locks[1], n->restart_falls[0],
           n->restart_falls[1], n->unlocks, n->locked, n->in_time, n->locked ? n->lock_min : -1,
           n->locked ? n->lock_sum / n->locked : -1, n->locked ? n->lock_max : -1, n->restarts, n->frame_lost);
  }
  mix_count_t *all = &mix_count[MIX_ORDERS];
  printf("LOCKMIX reads of STATUS and LOCK: %ld intervals, mean %.0f cycles, largest %d\n", mix_gaps,
         mix_gaps ? mix_gap_sum / mix_gaps : 0, mix_gap_max);
  printf("LOCKMIX false locks: CARRIER %d and EQ_DD %d in %d acquisitions (%d and %d of them ended by an automatic "
         "restart), stated rate below %.0e per acquisition each; none would bound the rate at %.2e (95%%)\n",
         all->false_locks[0] + all->restart_falls[0], all->false_locks[1] + all->restart_falls[1], all->acquisitions,
         all->restart_falls[0], all->restart_falls[1], ACQ_CARRIER_FALSE_LOCK,
         all->acquisitions ? 3.0 / all->acquisitions : 0);
}

static void test_lockdet_mixed(long cycles, int only_256) {
  int planned = only_256 ? MIX_ACQ_256 : channels == PLAN_COUNT ? MIX_ACQ_EIGHT : MIX_ACQ_TWO, started = 0;
  int end = tb_cycle() + (int)cycles;
  uint64_t draw = (only_256 ? MIX_SEED_256 : MIX_SEED) + 1000 * (uint64_t)(acq_run_seed - 1);
  mix_only_256 = only_256;
  SW_CHECK(channels == PLAN_COUNT || channels == 2, "the run needs the eight- or two-channel build, this one has %d",
           channels);
  memset(mix_chan, 0, sizeof mix_chan);
  memset(mix_count, 0, sizeof mix_count);
  mix_gap_max = 0;
  mix_gap_sum = 0;
  mix_gaps = 0;
  tb_sink_config(80, 0);

  /* first starts spread over a frame period or so */
  for (int c = 0; c < channels; c++) {
    mix_chan[c].state = MIX_WAITING;
    mix_chan[c].at = tb_cycle() + (c == 0 ? 0 : (int)(splitmix(&draw) % (uint64_t)mix_cycles(MIX_START_GAP_SYMBOLS)));
  }

  int next = tb_cycle();
  for (;;) {
    int busy = 0;
    for (int c = 0; c < channels; c++) {
      mix_chan_t *m = &mix_chan[c];
      if ((m->state == MIX_WAITING || m->state == MIX_DRAINING) && tb_cycle() >= m->at) {
        if (started < planned)
          mix_start(c, &draw, ++started);
        else
          m->state = MIX_DONE;
      }
      if (m->state == MIX_ACQUIRING || m->state == MIX_TAIL) mix_poll(c);
      if (m->state == MIX_ACQUIRING && mix_symbols(c) > ACQ_LOCK_SYMBOLS) mix_stop(c);
      if (m->state == MIX_TAIL) {
        double after = (tb_cycle() - m->ts_cycle) * m->symbols_per_cycle;
        int packets = tb_packets(c) - m->packets_at_ts;
        SW_CHECK(packets >= MIX_TAIL_PACKETS || after <= MIX_TAIL_SYMBOLS,
                 "channel %d: acquisition %d: %d packets in %.0f symbols after LOCK.TS", c, m->acquisition, packets,
                 MIX_TAIL_SYMBOLS);
        if (packets >= MIX_TAIL_PACKETS || after > MIX_TAIL_SYMBOLS) mix_stop(c);
      }
      busy |= m->state != MIX_DONE;
    }
    if (!busy || tb_cycle() >= end) break;
    next += MIX_POLL_MIN + (int)(splitmix(&draw) % (MIX_POLL_MAX - MIX_POLL_MIN + 1));
    if (next > tb_cycle()) wait_cycles(next - tb_cycle());
  }

  int unfinished = 0;
  for (int c = 0; c < channels; c++) unfinished += mix_chan[c].state != MIX_DONE;
  SW_CHECK(unfinished == 0, "%d channels still busy at the end of the run's %ld cycles", unfinished, cycles);
  mix_table();
  SW_CHECK(mix_count[MIX_ORDERS].acquisitions == planned, "%d of %d acquisitions ended",
           mix_count[MIX_ORDERS].acquisitions, planned);
}
