#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "eq_ring_table.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CHANNELS 8
#define NUM_TAPS 32
#define CENTRE_TAP 16
#define NUM_FEEDBACK 8
#define LMS_DELAY 4
#define LINE_LEN 42
#define DEC_RING 16
#define INDEX_RING 4
#define POWER_MAX ((1 << 20) - 1)
#define AVG_SHIFT 8
#define AVG_FRESH ((int64_t)0xFFFF << AVG_SHIFT)
#define RESTORE_SAMPLES 48
#define HOLD_SPAN (88 + RESTORE_SAMPLES)
#define GAIN_ONE ((int64_t)1 << 18)
#define GAIN_MIN ((int64_t)1 << 17)
#define GAIN_MAX (((int64_t)1 << 19) - 16)
#define GAIN_LEAK_SHIFT 10
#define GAIN_TRACK_SYMBOLS 511
#define LMS_AGE_MAX 1023 /* LMS symbols before the decision-directed phase detector */
/* Step of the LMS count per constant-modulus symbol that keeps the
   hand-over, and the figure that a slot must start from to keep it. A study
   build sets a step above LMS_AGE_MAX to return to the fourth power at
   every fallback. */
#ifndef SPELL_STEP
#define SPELL_STEP 8
#endif
#define HANDOVER_KEEP 8192
#define FIGURE_SHIFT 10
/* The narrow gear starts from the wide gear's mean phase advance per T/2
   sample, f + dP / 2 averaged over 2^FREQ_AVG_SHIFT symbols. Study builds
   set FREQ_START_PLAIN to average f alone, and a shift of 0 with it starts
   from the f of one symbol. */
#ifndef FREQ_AVG_SHIFT
#define FREQ_AVG_SHIFT 7
#endif
#ifndef FREQ_START_PLAIN
#define FREQ_START_PLAIN 0
#endif
#ifndef SETTLE_SYMBOLS
#define SETTLE_SYMBOLS 511 /* loop symbols with carrier_track before the narrow gear, and its trial */
#endif
/* symbols of the trial that run two shifts wider at the cross orders */
#ifndef TRIAL_WIDE_SYMBOLS
#define TRIAL_WIDE_SYMBOLS 256
#endif
#define NARROW_ENTER 655360
#define WIDE_ENTER 327680
#define ADVANCE_LIMIT ((int64_t)1 << 29) /* V is 30 bits signed */
#define FREQ_LIMIT ((int64_t)1 << 27)
#define OFFLOAD_SLOW 3 /* added to the offload shift at the square orders */
#define STEP_LIMIT ((int64_t)1 << 28)
#define POST_LIMIT ((int64_t)1 << 23)
#define QUARTER 256
#define RING_MEAN_SHIFT 10 /* mean |q|^2 of each symbol parity, times 2^10 */
#define RING_WINDOW 1024   /* symbols between two checks of the mean */
#define RING_WEIGHT_POINT 8
#define RING_QUAD_SHIFT 6
#define RING_REF_FRESH 5184 /* fresh mean, nominal at both cross orders */
#define LOOP_ERR_LIMIT ((int64_t)1 << 19)
#define QAM1024 5
/* 1024-QAM: the input carries 256 LSBs per level, so the feed-forward sum
   is shifted one less to keep 512 at the slicer */
#define OUT_SHIFT_1024 7
#define CMA_STEP_1024 20
#define LMS_ENTRY_1024 17 /* step shift until the phase loop hands over */
#define LOCK_WEIGHT_SHIFT_1024 1 /* decision error figure halved */
/* The hand-over also waits for the figure F to fall below this (half a
   level squared). The level-step constants can be overridden to compare
   with the 256-QAM restore. */
#ifndef HANDOVER_1024
#define HANDOVER_1024 8192
#endif
#ifndef SPAN_1024
#define SPAN_1024 40 /* hold samples ahead of the restore */
#endif
#ifndef RESTORE_SAMPLES_1024
#define RESTORE_SAMPLES_1024 96
#endif
#ifndef GAIN_INNER_1024
#define GAIN_INNER_1024 5 /* largest level that the restore reads */
#endif
#ifndef GAIN_TRACK_1024
#define GAIN_TRACK_1024 5 /* step 2^-k of the tracking after a restore */
#endif
#ifndef GAIN_SLOW_1024
#define GAIN_SLOW_1024 5 /* step 2^-k of the slow restore */
#endif
#ifndef GAIN_SLOW_INNER_1024
#define GAIN_SLOW_INNER_1024 GAIN_INNER_1024 /* largest level of the slow restore */
#endif
#ifndef GAIN_TRACK_INNER_1024
#define GAIN_TRACK_INNER_1024 GAIN_INNER_1024 /* largest level of the tracking */
#endif
/* Bounds of the slicer gain at 1024-QAM, those of the other orders unless a
   study build narrows them */
#ifndef GAIN_MIN_1024
#define GAIN_MIN_1024 GAIN_MIN
#endif
#ifndef GAIN_MAX_1024
#define GAIN_MAX_1024 GAIN_MAX
#endif
/* Before the hand-over, update on a rail only where the decision-directed
   and the constant-modulus error agree in sign. Off unless a study build
   sets it. */
#ifndef STOP_GO_1024
#define STOP_GO_1024 0
#endif

/* Level detector and rate-limited leak, at every order but 1024-QAM */
#define LEAK_MAX 4       /* largest leak step of the slicer gain */
#define LEVEL_SHIFT 4    /* time constant of V, 2^k symbols */
#define NOISE_SHIFT 10   /* time constant of the mean |q|, 2^k symbols */
#define LEVEL_LIMIT 2047 /* bound of q in V and in the mean |q| */
#define LEVEL_FLOOR 336  /* floor of the threshold at 128- and 256-QAM */
#define SELF_HOLD 24     /* symbols of a self-hold */
#define FIGURE_CAP 4096  /* A_p / 2^8 at the start of a hold */
#define GAIN_BEFORE_SHIFT 4
#define OUTER_FLOOR 2048      /* floor of the outer threshold at 256-QAM */
#define OUTER_NOISE_SHIFT 2   /* outer threshold over the noise term of V */
#define OUTER_VETO 1024       /* W that a trigger of V toward a lower gain needs */
#define SELF_ERROR_LIMIT 512  /* bound of the inner error sum in a self-restore */
/* A study build can leave the detector's triggers out, as a reference */
#ifndef LEVEL_DETECTOR
#define LEVEL_DETECTOR 1
#endif
#define SPREAD_SHIFT 7        /* time constant of D, 2^k symbols */
#define SPREAD_LIMIT 4095     /* bound of the spread of one symbol */
#define SPREAD_LEVEL 10       /* V must exceed this many times the mean spread */
#define SPREAD_OUTER 20       /* and W this many */
#define TURN_SHIFT 4          /* time constant of R, 2^k symbols */
#define TURN_LIMIT 4095       /* bound of the turn of one symbol over E|d|^2 */
#define TURN_PHI_MAX 127      /* bound of 512 phi, in quarter LSBs */
#define LOOP_MEAN_SHIFT 8     /* time constant of E_m, 2^k symbols */

enum { EQ_HOLD = 0, EQ_CMA = 1, EQ_LMS = 2 };
enum { GEAR_WIDE = 0, GEAR_NARROW = 1 };
enum { GAIN_NONE, GAIN_FAST, GAIN_SLOW, GAIN_TRACK, GAIN_LEAK };

typedef struct {
  int64_t re, im;
} cpx;

typedef struct {
  int kp_mantissa, kp_shift, ki_mantissa, ki_shift;
} gain;

typedef struct {
  int64_t tap_re[NUM_TAPS], tap_im[NUM_TAPS];
  int64_t fb_re[NUM_FEEDBACK], fb_im[NUM_FEEDBACK]; /* b_1 .. b_8 */
  cpx line[LINE_LEN];
  int dec_re[DEC_RING], dec_im[DEC_RING];
  int64_t rot_re[LMS_DELAY], rot_im[LMS_DELAY]; /* e_rot at n mod 4 */
  int64_t ff_re[LMS_DELAY], ff_im[LMS_DELAY];   /* e_ff at n mod 4 */
  int err_mode[LMS_DELAY];
  unsigned count;
  int64_t avg; /* decision error power average, times 2^AVG_SHIFT */
  /* phase loop */
  uint32_t theta;
  int64_t freq;
  int64_t freq_avg; /* phase advance averaged in the wide gear, loaded at a switch to narrow, and
                       in the narrow gear's trial the lock figure at the switch */
  int settle;       /* loop symbols with carrier_track, saturating, from the last switch to narrow */
  int gear;
  int32_t figure;
  int index[INDEX_RING];
  int64_t quad_re, quad_im; /* fourth power of the symbol before, 8 bits */
  int64_t ring_mean[2];      /* mean |q|^2 of the even and odd symbols, times 2^10 */
  int64_t ring_ref;          /* mean at the last check */
  int ring_count;            /* symbols since the last check */
  int ring_settled;          /* the mean moved by 0.1 dB or less over the last window */
  int frozen;                /* a fallback without a switch to the narrow gear since */
  int lms_last;              /* the symbol before ran LMS */
  /* level-step hold */
  int hold_count;
  int held_flag;
  int first_of_slot;
  int fb_keep_taken, fb_keep_slot; /* gear at the slot's first sweep, taken once a slot */
  int slot_symbols, slot_held;
  int64_t slot_fed; /* moves of f other than the offload on the held symbols of the slot */
  int held_run; /* symbols held in a row */
  /* slicer gain after symbol n at n mod 4, Q2.18, and symbols of tracking left */
  int64_t slicer_gain[INDEX_RING];
  int gain_track;
  int lms_age; /* LMS symbols since the switch, saturating */
  int handed;  /* the phase loop runs the decision-directed detector */
  int64_t level_avg, noise_avg; /* V and the mean |q| */
  int64_t outer_avg;            /* W */
  int64_t spread_avg, spread_last; /* D and the last level-normalized inner error */
  int64_t turn_avg;                /* R, the mean turn of the decisions over E|d|^2 */
  int64_t loop_mean;               /* E_m, the mean decision-directed loop error, times 2^LOOP_MEAN_SHIFT */
  int self_hold, trigger[INDEX_RING]; /* trigger: -1 lower the gain, +1 raise it */
  int self_up;                  /* the self-hold raises the gain */
  int64_t gain_before; /* slicer gain before the first self-hold of a tracking period */
  int revert;          /* gain_before is valid, a restore period is open */
  int self_moved;      /* a self-restore moved the gain since b was kept or since the last revert */
  long triggers;
  /* settings of the current slot */
  int order, dfe, eq_mode, cma_step, lms_step, carrier_enable, carrier_track, offload_shift;
  gain wide, narrow, track;
} chan_state;

static chan_state chans[MAX_CHANNELS];

/* Events of the whole run, for the testbench's coverage checks */
enum {
  STAT_SKIPPED,
  STAT_FB_CLEARS,
  STAT_OVERLOADS,
  STAT_WIDE,
  STAT_NARROW,
  STAT_DD,
  STAT_TO_NARROW,
  STAT_TO_WIDE,
  STAT_HELD,
  STAT_POSTS,
  STAT_HELD_SLOTS,
  STAT_AXIS_TURNS,
  STAT_WIDE_BAD,
  STAT_SWAPPED_BAD,
  STAT_RESTORE,   /* symbols of an amplitude restore in LMS */
  STAT_GAIN_OFF,  /* symbols that left a slicer gain other than one */
  STAT_RING,      /* phase-loop updates with the ring-weighted detector */
  STAT_FROZEN,    /* phase-loop updates with f held after a fallback */
  STAT_SPELL,     /* constant-modulus symbols that keep the hand-over */
  STAT_SPELL_FIGURE, /* hand-overs given up in constant modulus on the figure */
  STAT_SPELL_END, /* hand-overs given up in constant modulus at the end of the count */
  STAT_FB_KEPT,   /* constant-modulus symbols that apply kept feedback taps other than zero */
  STAT_COUNT
};
static long stats[STAT_COUNT];

static const int level_limit[6] = {3, 5, 7, 11, 15, 31};
static const int corner_limit[6] = {3, 3, 7, 7, 15, 31};
static const int64_t cma_radius[6] = {211, 419, 928, 1762, 3795, 15264};
static const int cma_shift[6] = {8, 9, 10, 11, 12, 14};
static const int64_t overload_modulus[6] = {39, 62, 142, 227, 539, 2102};
static const int step_lms[6] = {12, 13, 14, 15, 16, 19};
static const int nda_shift[6] = {5, 5, 6, 6, 7, 8};
static const int nda_product[6] = {6, 7, 6, 7, 6, 6}; /* p */
static const int nda_scale[6] = {0, 2, 0, 2, 0, 0};   /* a */
static const int dd_scale[6] = {4, 3, 2, 1, 0, 0};    /* r, 1024-QAM shifts by 2 more */
static const int wide_slow[6] = {0, 1, 0, 1, 0, 0};   /* j_w */
static const int narrow_slow[6] = {0, 2, 0, 2, 0, 0}; /* j_n */
static const int freq_slow[6] = {0, 5, 0, 4, 0, 0};   /* j_f */
static const int freq_mantissa = 8, freq_shift = 12;
#define QUAD_SHIFT 8

static int sin_quarter[QUARTER], cos_quarter[QUARTER];
static int tables_ready;

static void make_tables(void) {
  for (int j = 0; j < QUARTER; j++) {
    sin_quarter[j] = (int)floor(32767.0 * sin(2 * M_PI * j / 1024.0) + 0.5);
    cos_quarter[j] = (int)floor(32767.0 * cos(2 * M_PI * j / 1024.0) + 0.5);
  }
  tables_ready = 1;
}

static int64_t sat(int64_t v, int bits) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
  int64_t lo = -((int64_t)1 << (bits - 1));
  return v > hi ? hi : (v < lo ? lo : v);
}

static int64_t clamp(int64_t v, int64_t lo, int64_t hi) { return v > hi ? hi : (v < lo ? lo : v); }

/* Arithmetic right shift, rounding toward minus infinity. */
static int64_t asr(int64_t v, int n) {
  return v >= 0 ? (v >> n) : -((-v + ((int64_t)1 << n) - 1) >> n);
}

static int64_t sat_nda(int64_t v) { return v > 127 ? 127 : (v < -127 ? -127 : v); }

static int order_index(int order) { return (order >= 0 && order <= QAM1024) ? order : 4; }

static gain unpack_gain(int packed) {
  gain g = {(packed >> 14) & 15, (packed >> 9) & 31, (packed >> 5) & 15, packed & 31};
  return g;
}

void eqm_reset(int ch) {
  if (!tables_ready) make_tables();
  memset(&chans[ch], 0, sizeof(chans[ch]));
  chans[ch].tap_re[CENTRE_TAP] = 1 << 18;
  chans[ch].avg = AVG_FRESH;
  chans[ch].order = 4;
  for (int i = 0; i < INDEX_RING; i++) chans[ch].slicer_gain[i] = GAIN_ONE;
  chans[ch].lms_age = LMS_AGE_MAX;
  chans[ch].ring_mean[0] = chans[ch].ring_mean[1] = (int64_t)RING_REF_FRESH << RING_MEAN_SHIFT;
  chans[ch].ring_ref = RING_REF_FRESH;
}

/* Error of an inner decision on one axis, signed toward the decision; at
   32-QAM an axis that the corner clamp moved is skipped */
static int64_t inner_error(int level, int64_t sample, int o, int inner) {
  if (level > inner || level < -inner) return 0;
  int64_t e = 512 * (int64_t)level - sample;
  if (o == 1 && (e > 512 || e < -512)) return 0;
  return level < 0 ? -e : e;
}


/* Settings sampled at the swap that starts the channel's slot. */
void eqm_slot(int ch, int order, int dfe, int eq_mode, int cma_step, int lms_step, int carrier_enable,
              int carrier_track, int phase_wide, int phase_narrow, int carrier_trk, int offload_shift) {
  chan_state *st = &chans[ch];
  st->order = order;
  st->dfe = dfe;
  st->eq_mode = eq_mode;
  st->cma_step = cma_step;
  st->lms_step = lms_step;
  st->carrier_enable = carrier_enable;
  st->carrier_track = carrier_track;
  st->wide = unpack_gain(phase_wide);
  st->narrow = unpack_gain(phase_narrow);
  st->track = unpack_gain(carrier_trk);
  st->offload_shift = offload_shift;
  st->first_of_slot = 1;
  st->fb_keep_taken = 0;
  st->slot_symbols = 0;
  st->slot_fed = 0;
  st->slot_held = 0;
}


static int clamp_level(int v, int limit) { return v > limit ? limit : (v < -limit ? -limit : v); }

static int64_t rough_mag(int64_t v) { return v >= 0 ? v : -v - 1; }

/* A decision given from outside for the next symbol, which replaces the
   slicer's. Only the study programs set it. */
static int given_valid, given_re, given_im;
void eqm_give_decision(int re, int im) {
  given_valid = 1;
  given_re = re;
  given_im = im;
}

static void slice(int64_t sre, int64_t sim, int order, int *dre, int *dim) {
  int o = order_index(order);
  int lr = clamp_level(2 * (int)asr(sre, 10) + 1, level_limit[o]);
  int li = clamp_level(2 * (int)asr(sim, 10) + 1, level_limit[o]);
  int c = corner_limit[o];
  if ((lr > c || lr < -c) && (li > c || li < -c)) {
    if (rough_mag(sre) >= rough_mag(sim))
      li = li < 0 ? -c : c;
    else
      lr = lr < 0 ? -c : c;
  }
  *dre = lr;
  *dim = li;
}

/* Step shift of the mode: a non-zero field replaces the built-in shift. */
static int step_of(int o, int eq_mode, int cma_step, int lms_step) {
  if (eq_mode == EQ_CMA && o == QAM1024) return cma_step ? cma_step : CMA_STEP_1024;
  if (eq_mode == EQ_CMA) return cma_step ? cma_step : step_lms[o] + 2;
  return lms_step ? lms_step : step_lms[o];
}

/* 32,767 (cos, sin) of 2 pi i / 1,024 from the quarter-wave tables. The
   axis entry counts as 32,768, so multiples of 90 degrees rotate exactly. */
static void rotation(int i, int64_t *c, int64_t *s) {
  int q = (i >> 8) & 3, j = i & 0xFF;
  int64_t sv = sin_quarter[j], cv = j == 0 ? 32768 : cos_quarter[j];
  stats[STAT_AXIS_TURNS] += j == 0 && q != 0;
  switch (q) {
    case 0: *c = cv; *s = sv; break;
    case 1: *c = -sv; *s = cv; break;
    case 2: *c = -cv; *s = -sv; break;
    default: *c = sv; *s = -cv; break;
  }
}

static int64_t tap_step(int64_t tap, int64_t u, int step) {
  return sat(tap + asr(u, step) + (asr(u, step - 1) & 1), 20);
}

static int theta_index(uint32_t theta) { return (int)((((uint64_t)theta + (1u << 21)) >> 22) & 1023); }

/* Cycles after S, the first read of a sweep, at which each group of
   context writes lands, and the offload post leaves. The count is written
   at S - 1, so a symbol that has started always counts. */
enum {
  WRITE_TAPS_LOW = 5,
  WRITE_TAPS_HIGH = 8,
  WRITE_FEEDBACK = 11,
  WRITE_DECISION = 15,
  WRITE_POST = 20,
  WRITE_ERRORS = 21,
  WRITE_LOOP = 22
};

/* A restart in cycle S + cut cancels the writes of the symbol from that
   cycle on; a symbol whose sweep would start after it (cut < 0) never
   starts. Without a restart cut is larger than every write's cycle. */
static void cancel_writes(chan_state *st, const chan_state *before, unsigned n, int cut, int *foff_valid) {
  if (cut <= WRITE_TAPS_LOW) {
    memcpy(st->tap_re, before->tap_re, sizeof(st->tap_re[0]) * NUM_TAPS / 2);
    memcpy(st->tap_im, before->tap_im, sizeof(st->tap_im[0]) * NUM_TAPS / 2);
  }
  if (cut <= WRITE_TAPS_HIGH) {
    memcpy(&st->tap_re[NUM_TAPS / 2], &before->tap_re[NUM_TAPS / 2], sizeof(st->tap_re[0]) * NUM_TAPS / 2);
    memcpy(&st->tap_im[NUM_TAPS / 2], &before->tap_im[NUM_TAPS / 2], sizeof(st->tap_im[0]) * NUM_TAPS / 2);
  }
  if (cut <= WRITE_FEEDBACK) {
    memcpy(st->fb_re, before->fb_re, sizeof(st->fb_re));
    memcpy(st->fb_im, before->fb_im, sizeof(st->fb_im));
  }
  if (cut <= WRITE_DECISION) {
    st->dec_re[n & (DEC_RING - 1)] = before->dec_re[n & (DEC_RING - 1)];
    st->dec_im[n & (DEC_RING - 1)] = before->dec_im[n & (DEC_RING - 1)];
  }
  if (cut <= WRITE_POST) *foff_valid = 0;
  if (cut <= WRITE_ERRORS) {
    int slot = n & (LMS_DELAY - 1);
    st->rot_re[slot] = before->rot_re[slot];
    st->rot_im[slot] = before->rot_im[slot];
    st->ff_re[slot] = before->ff_re[slot];
    st->ff_im[slot] = before->ff_im[slot];
    st->err_mode[slot] = before->err_mode[slot];
    st->avg = before->avg;
    st->held_flag = before->held_flag;
    st->first_of_slot = before->first_of_slot;
    st->slicer_gain[n & (INDEX_RING - 1)] = before->slicer_gain[n & (INDEX_RING - 1)];
    st->level_avg = before->level_avg;
    st->noise_avg = before->noise_avg;
    st->outer_avg = before->outer_avg;
    st->spread_avg = before->spread_avg;
    st->spread_last = before->spread_last;
    st->turn_avg = before->turn_avg;
    st->loop_mean = before->loop_mean;
    st->trigger[n & (INDEX_RING - 1)] = before->trigger[n & (INDEX_RING - 1)];
    st->gain_before = before->gain_before;
  }
  if (cut <= WRITE_LOOP) {
    memcpy(st->ring_mean, before->ring_mean, sizeof(st->ring_mean));
    st->ring_ref = before->ring_ref;
    st->ring_count = before->ring_count;
    st->ring_settled = before->ring_settled;
    st->frozen = before->frozen;
    st->lms_last = before->lms_last;
    st->theta = before->theta;
    st->freq = before->freq;
    st->slot_fed = before->slot_fed;
    st->freq_avg = before->freq_avg;
    st->settle = before->settle;
    st->gear = before->gear;
    st->figure = before->figure;
    st->quad_re = before->quad_re;
    st->quad_im = before->quad_im;
    st->index[n & (INDEX_RING - 1)] = before->index[n & (INDEX_RING - 1)];
  }
}

int eqm_sample(int ch, int data_valid, int re, int im, int strobe, int hold, int cut, int *z_re, int *z_im,
               int *d_re, int *d_im, int *d_hold, int *foff_valid, int *foff) {
  chan_state *st = &chans[ch];
  int o = order_index(st->order), eq_mode = st->eq_mode, dfe = st->dfe;
  *foff_valid = 0;
  *foff = 0;
  if (!data_valid) return 0;

  memmove(&st->line[1], &st->line[0], sizeof(cpx) * (LINE_LEN - 1));
  st->line[0].re = re;
  st->line[0].im = im;
  int restore = o == QAM1024 ? RESTORE_SAMPLES_1024 : RESTORE_SAMPLES;
  if (hold)
    st->hold_count = o == QAM1024 ? SPAN_1024 + RESTORE_SAMPLES_1024 : HOLD_SPAN;
  else if (st->hold_count != 0)
    st->hold_count--;
  if (!strobe || cut < 0) return 0;

  chan_state before = *st;
  unsigned n = st->count;

  /* in constant modulus the feedback taps stay in use, frozen, while the gear
     that the channel's previous slot left is narrow; the gear is read at the
     slot's first sweep start */
  if (!st->fb_keep_taken) {
    st->fb_keep_slot = st->gear == GEAR_NARROW;
    st->fb_keep_taken = 1;
  }
  int fb_keep = eq_mode == EQ_CMA && st->fb_keep_slot;
  int feedback = dfe && (eq_mode == EQ_LMS || fb_keep);
  if (dfe && fb_keep)
    for (int k = 0; k < NUM_FEEDBACK; k++)
      if (st->fb_re[k] || st->fb_im[k]) {
        stats[STAT_FB_KEPT]++;
        break;
      }
  int self = 0, self_count = 0;
  if (o != QAM1024) {
    if (st->trigger[n & (INDEX_RING - 1)]) {
      st->self_hold = SELF_HOLD;
      st->self_up = st->trigger[n & (INDEX_RING - 1)] > 0;
    }
    self_count = st->self_hold;
    self = self_count != 0;
    if (self) st->self_hold--;
  }
  int held = st->hold_count != 0 || self;

  /* the phase loop takes the decision-directed detector and the tracking
     gains only after LMS_AGE_MAX symbols of LMS, and a channel that has
     handed over keeps them through a constant-modulus spell while the count
     steps down by SPELL_STEP and the figure that each slot starts from stays
     below HANDOVER_KEEP */
  int phase_dd = 0;
  if (eq_mode == EQ_LMS) {
    int handed = st->lms_age == LMS_AGE_MAX || st->handed;
    phase_dd = handed;
    /* at 1024-QAM also only once the decision error figure has settled */
    if (o == QAM1024 && (st->avg >> AVG_SHIFT) >= HANDOVER_1024) phase_dd = 0;
    st->lms_age = handed ? LMS_AGE_MAX : st->lms_age + 1;
    st->handed = phase_dd;
  } else if (eq_mode == EQ_CMA) {
    int count_left = st->lms_age >= SPELL_STEP;
    int figure_low = !st->first_of_slot || (st->avg >> AVG_SHIFT) < HANDOVER_KEEP;
    phase_dd = st->handed && count_left && figure_low;
    stats[STAT_SPELL] += phase_dd;
    stats[STAT_SPELL_FIGURE] += st->handed && count_left && !figure_low;
    stats[STAT_SPELL_END] += st->handed && !count_left;
    st->lms_age = phase_dd ? st->lms_age - SPELL_STEP : 0;
    st->handed = phase_dd;
  }

  /* slicer gain step: restore in the last RESTORE_SAMPLES of a hold, then
     tracking, then the leak alone, all in LMS */
  int gain_step = GAIN_NONE;
  int revert = 0;
  /* outside LMS a symbol that is not self-held also reverts and ends the
     restore period, since no track or leak step follows there to hand the
     self-restore over */
  /* a symbol outside LMS that is not self-held reverts and closes the
     restore period; the first flagged symbol after a self-restore reverts
     and keeps the period open */
  int not_lms = eq_mode != EQ_LMS && !self;
  if (st->revert && ((st->hold_count != 0 && st->self_moved) || not_lms)) {
    revert = 1;
    st->self_moved = 0;
    if (not_lms) st->revert = 0;
    if (eq_mode != EQ_LMS) st->gain_track = 0;
  }
  if (st->gain_track == 0 && st->hold_count == 0 && !self) st->revert = 0;
  if (!st->revert) st->self_moved = 0;
  if (!st->revert && self_count == SELF_HOLD && st->hold_count == 0 && eq_mode == EQ_LMS) {
    st->gain_before = st->slicer_gain[(n - 1) & (INDEX_RING - 1)] >> GAIN_BEFORE_SHIFT;
    st->revert = 1;
  }
  if (st->revert && self && st->hold_count == 0 && eq_mode == EQ_LMS) st->self_moved = 1;
  if (eq_mode == EQ_LMS) {
    if (st->hold_count == 0 && self) {
      gain_step = self_count > SELF_HOLD / 2 ? GAIN_FAST : GAIN_SLOW;
      st->gain_track = GAIN_TRACK_SYMBOLS;
    } else if (st->hold_count == 0) {
      gain_step = st->gain_track ? GAIN_TRACK : GAIN_LEAK;
      if (st->gain_track) st->gain_track--;
    } else if (st->hold_count <= restore) {
      gain_step = st->hold_count > restore / 2 ? GAIN_FAST : GAIN_SLOW;
      st->gain_track = GAIN_TRACK_SYMBOLS;
    }
  }

  /* feed-forward sum with three products per tap, each floored by 2^6 */
  int64_t k1 = 0, k2 = 0, k3 = 0;
  for (int k = 0; k < NUM_TAPS; k++) {
    cpx x = st->line[k];
    int64_t wr = asr(st->tap_re[k], 4), wi = asr(st->tap_im[k], 4);
    k1 += asr(wr * (x.re + x.im), 6);
    k2 += asr(x.re * (wi - wr), 6);
    k3 += asr(x.im * (wr + wi), 6);
  }
  int out_shift = o == QAM1024 ? OUT_SHIFT_1024 : 8;
  int64_t yre = sat(asr(k1 - k3, out_shift), 16), yim = sat(asr(k1 + k2, out_shift), 16);

  /* feedback sum on the decisions of symbols n - 1 to n - 8 */
  int64_t bre = 0, bim = 0;
  if (feedback) {
    for (int k = 1; k <= NUM_FEEDBACK; k++) {
      unsigned idx = (n - (unsigned)k) & (DEC_RING - 1);
      int64_t vr = asr(st->fb_re[k - 1], 4), vi = asr(st->fb_im[k - 1], 4);
      bre += vr * st->dec_re[idx] - vi * st->dec_im[idx];
      bim += vr * st->dec_im[idx] + vi * st->dec_re[idx];
    }
  }

  /* rotator, with the index that the update of symbol n - 3 stored */
  int rot_index = st->index[(n + 1) & (INDEX_RING - 1)];
  int64_t c, s;
  rotation(rot_index, &c, &s);
  /* scaled by the slicer gain that the same symbol left, Q2.14 */
  int64_t applied = st->slicer_gain[(n + 1) & (INDEX_RING - 1)] >> 4;
  int64_t cg = asr(c * applied + (1 << 13), 14), sg = asr(s * applied + (1 << 13), 14);
  int64_t zre = sat(asr(yre * cg + yim * sg + 1024 * bre + (1 << 14), 15), 16);
  int64_t zim = sat(asr(yim * cg - yre * sg + 1024 * bim + (1 << 14), 15), 16);

  /* delayed tap update with the errors of symbol n - 4, if made in the same mode */
  if (eq_mode == EQ_CMA || eq_mode == EQ_LMS) {
    int step = step_of(o, eq_mode, st->cma_step, st->lms_step);
    if (o == QAM1024 && eq_mode == EQ_LMS && !st->lms_step && !phase_dd) step = LMS_ENTRY_1024;
    int slot = n & (LMS_DELAY - 1);
    int current = st->err_mode[slot] == eq_mode;
    stats[STAT_SKIPPED] += !current;
    int64_t er = current ? st->ff_re[slot] : 0, ei = current ? st->ff_im[slot] : 0;
    for (int k = 0; k < NUM_TAPS; k++) {
      cpx x = st->line[k + 2 * LMS_DELAY];
      int64_t m1 = x.re * (er + ei);
      int64_t m2 = er * (x.re + x.im);
      int64_t m3 = ei * (x.re - x.im);
      st->tap_re[k] = tap_step(st->tap_re[k], m1 - m3, step);
      st->tap_im[k] = tap_step(st->tap_im[k], m1 - m2, step);
    }
    if (feedback && eq_mode == EQ_LMS) {
      int64_t rr = current ? st->rot_re[slot] : 0, ri = current ? st->rot_im[slot] : 0;
      for (int k = 1; k <= NUM_FEEDBACK; k++) {
        unsigned idx = (n - LMS_DELAY - (unsigned)k) & (DEC_RING - 1);
        int64_t dr = st->dec_re[idx], di = st->dec_im[idx];
        st->fb_re[k - 1] = tap_step(st->fb_re[k - 1], 512 * (rr * dr + ri * di), step);
        st->fb_im[k - 1] = tap_step(st->fb_im[k - 1], 512 * (ri * dr - rr * di), step);
      }
    } else if (!feedback) {
      stats[STAT_FB_CLEARS] += dfe;
      memset(st->fb_re, 0, sizeof(st->fb_re));
      memset(st->fb_im, 0, sizeof(st->fb_im));
    }
  }

  /* decision and errors on the rotated side */
  int dre, dim;
  slice(zre, zim, o, &dre, &dim);
  if (given_valid) {
    dre = given_re;
    dim = given_im;
    given_valid = 0;
  }
  int64_t dd_re = sat((int64_t)dre * 512 - zre, 16), dd_im = sat((int64_t)dim * 512 - zim, 16);
  int64_t modulus = zre * zre + zim * zim;
  int64_t g = sat(cma_radius[o] - (modulus >> 14), 16);
  int64_t cma_re = sat(asr(zre * g, cma_shift[o]), 16), cma_im = sat(asr(zim * g, cma_shift[o]), 16);
  int overload = llabs(dd_re) > 1024 || llabs(dd_im) > 1024;
  int modulus_overload = modulus > ((int64_t)overload_modulus[o] << 18);

  int64_t err_re = 0, err_im = 0;
  if ((eq_mode == EQ_CMA && modulus_overload) || (eq_mode == EQ_LMS && overload)) {
    stats[STAT_OVERLOADS]++;
  } else if (held) {
  } else if (eq_mode == EQ_CMA) {
    err_re = cma_re;
    err_im = cma_im;
  } else if (eq_mode == EQ_LMS) {
    err_re = dd_re;
    err_im = dd_im;
    if (STOP_GO_1024 && o == QAM1024 && !phase_dd) {
      if (dd_re * cma_re <= 0) err_re = 0;
      if (dd_im * cma_im <= 0) err_im = 0;
    }
  }
  int slot = n & (LMS_DELAY - 1);
  st->rot_re[slot] = err_re;
  st->rot_im[slot] = err_im;
  st->ff_re[slot] = sat(asr(err_re * c - err_im * s + (1 << 14), 15), 16);
  st->ff_im[slot] = sat(asr(err_im * c + err_re * s + (1 << 14), 15), 16);
  st->err_mode[slot] = eq_mode;

  /* decision error power average, of symbols not held */
  if (!held) {
    int64_t power = (dd_re * dd_re + dd_im * dd_im) >> 4;
    st->avg = st->avg - (st->avg >> AVG_SHIFT) + (power > POWER_MAX ? POWER_MAX : power);
  }
  /* figure capped at the start of a hold */
  int hold_start = self_count == SELF_HOLD || (o != QAM1024 && eq_mode == EQ_LMS && st->hold_count == HOLD_SPAN);
  if (hold_start && st->avg > ((int64_t)FIGURE_CAP << AVG_SHIFT)) st->avg = (int64_t)FIGURE_CAP << AVG_SHIFT;
  st->dec_re[n & (DEC_RING - 1)] = dre;
  st->dec_im[n & (DEC_RING - 1)] = dim;
  st->count = (n + 1) & (DEC_RING - 1);

  /* turn of the decisions: R averages (zim dre - zre dim) / E|d|^2, which a
     rotation by phi makes 512 phi, and each inner axis loses the part
     phi 512 l that the rotation gives it from the other axis' level l */
  int64_t turn_sum = 0;
  if (o != QAM1024) {
    static const int turn_mult[5] = {13, 13, 3, 3, 3}; /* 1 / E|d|^2 as m / 2^s */
    static const int turn_shift[5] = {5, 6, 5, 6, 7};  /* s less the two fraction bits */
    int64_t phi = clamp(asr(st->turn_avg, TURN_SHIFT), -TURN_PHI_MAX, TURN_PHI_MAX);
    if (dre >= -3 && dre <= 3 && !(o == 1 && llabs(512 * (int64_t)dre - zre) > 512))
      turn_sum += (dre < 0 ? -phi : phi) * dim;
    if (dim >= -3 && dim <= 3 && !(o == 1 && llabs(512 * (int64_t)dim - zim) > 512))
      turn_sum -= (dim < 0 ? -phi : phi) * dre;
    turn_sum = asr(turn_sum, 2);
    if (st->hold_count == 0) {
      int64_t turn = clamp(asr((zim * dre - zre * dim) * turn_mult[o], turn_shift[o]), -TURN_LIMIT, TURN_LIMIT);
      st->turn_avg += turn - asr(st->turn_avg, TURN_SHIFT);
    }
  }

  /* slicer gain update on the inner decisions */
  {
    static const int gain_shift[5] = {0, 6, 4, 3, 0};
    int64_t prev = revert ? st->gain_before << GAIN_BEFORE_SHIFT : st->slicer_gain[(n - 1) & (INDEX_RING - 1)];
    int inner = o != QAM1024             ? 3
                : gain_step == GAIN_SLOW  ? GAIN_SLOW_INNER_1024
                : gain_step == GAIN_TRACK ? GAIN_TRACK_INNER_1024
                                          : GAIN_INNER_1024;
    int64_t sum = inner_error(dre, zre, o, inner) + inner_error(dim, zim, o, inner);
    /* less the part that the turn of the decisions gives it, as in q */
    if (o != QAM1024) sum -= turn_sum;
    /* a self-restore that raises the gain skips a level-3 axis that asks
       for less, since a 5 sent below -1.9 dB is decided 3 */
    if (o != QAM1024 && self && st->hold_count == 0) {
      int64_t er = inner_error(dre, zre, o, 3), ei = inner_error(dim, zim, o, 3);
      if (st->self_up && (dre == 3 || dre == -3) && er < 0) er = 0;
      if (st->self_up && (dim == 3 || dim == -3) && ei < 0) ei = 0;
      sum = clamp(er + ei, -SELF_ERROR_LIMIT, SELF_ERROR_LIMIT);
    }
    int up = gain_shift[gain_step];
    if (o == QAM1024 && gain_step == GAIN_TRACK) up = 9 - GAIN_TRACK_1024;
    if (o == QAM1024 && gain_step == GAIN_SLOW) up = 9 - GAIN_SLOW_1024;
    int64_t delta = (gain_step == GAIN_FAST || gain_step == GAIN_SLOW || gain_step == GAIN_TRACK)
                        ? sum * ((int64_t)1 << up)
                        : 0;
    int64_t leak = (gain_step == GAIN_TRACK || gain_step == GAIN_LEAK) ? asr(prev - GAIN_ONE, GAIN_LEAK_SHIFT) : 0;
    if (o != QAM1024) leak = clamp(leak, -LEAK_MAX, LEAK_MAX);
    st->slicer_gain[n & (INDEX_RING - 1)] = o == QAM1024 ? clamp(prev + delta - leak, GAIN_MIN_1024, GAIN_MAX_1024)
                                                        : clamp(prev + delta - leak, GAIN_MIN, GAIN_MAX);
    stats[STAT_RESTORE] += gain_step == GAIN_FAST || gain_step == GAIN_SLOW;
    /* level detector on the inner errors */
    int trigger = 0;
    if (o != QAM1024) {
      static const int floor_shift[5] = {2, 1, 1, 0, 0};
      /* threshold over the mean |q|: 24, 28, 28, 34 and 40 times, as two shifted terms */
      static const int noise_first[5] = {4, 5, 5, 5, 5};
      static const int noise_second[5] = {3, 2, 2, 1, 3};
      static const int noise_sign[5] = {1, -1, -1, 1, 1};
      int64_t q = clamp(inner_error(dre, zre, o, 3) + inner_error(dim, zim, o, 3) - turn_sum, -LEVEL_LIMIT, LEVEL_LIMIT);
      if (st->hold_count == 0) st->noise_avg += (q < 0 ? -q : q) - (st->noise_avg >> NOISE_SHIFT);
      /* spread of the inner errors: the change of the level-normalized error
         from one inner axis to the next, which a gain error does not raise */
      if (st->hold_count == 0) {
        int64_t dev = 0;
        int lv[2] = {dre, dim};
        int64_t zv[2] = {zre, zim};
        for (int a = 0; a < 2; a++) {
          int l = lv[a];
          if (l > 3 || l < -3) continue;
          int64_t e = 512 * (int64_t)l - zv[a];
          if (o == 1 && (e > 512 || e < -512)) continue;
          int64_t qa = l < 0 ? -e : e;
          int64_t g = clamp((l == 1 || l == -1) ? 3 * qa : qa, -LEVEL_LIMIT, LEVEL_LIMIT);
          int64_t step = g - st->spread_last;
          dev += step < 0 ? -step : step;
          st->spread_last = g;
        }
        if (dev > SPREAD_LIMIT) dev = SPREAD_LIMIT;
        st->spread_avg += dev - (st->spread_avg >> SPREAD_SHIFT);
      }
      if (LEVEL_DETECTOR && phase_dd && eq_mode == EQ_LMS && !held) {
        int64_t mean = st->noise_avg >> NOISE_SHIFT;
        int64_t noise = (mean << noise_first[o]) + noise_sign[o] * (mean << noise_second[o]);
        /* outer error, outward positive, on the axes decided at the largest level */
        int top = level_limit[o];
        int64_t w = 0;
        if (dre == top || dre == -top) w += (zre < 0 ? -zre : zre) - 512 * (int64_t)top;
        if (dim == top || dim == -top) w += (zim < 0 ? -zim : zim) - 512 * (int64_t)top;
        w = clamp(w, -LEVEL_LIMIT, LEVEL_LIMIT);
        st->outer_avg += w - asr(st->outer_avg, LEVEL_SHIFT);
        static const int outer_half[5] = {2, 2, 1, 1, 0}; /* floor 2, 2, 1.5, 1.5 and 1 times */
        int64_t outer_threshold = OUTER_FLOOR + (OUTER_FLOOR >> 1) * outer_half[o];
        if ((noise << OUTER_NOISE_SHIFT) > outer_threshold) outer_threshold = noise << OUTER_NOISE_SHIFT;
        int64_t spread = st->spread_avg >> SPREAD_SHIFT;
        if (st->outer_avg > outer_threshold && st->outer_avg > spread * SPREAD_OUTER) {
          trigger = -1;
          st->outer_avg = 0;
          st->level_avg = 0;
          st->triggers++;
        }
        st->level_avg += q - asr(st->level_avg, LEVEL_SHIFT);
        int64_t threshold = (int64_t)LEVEL_FLOOR << floor_shift[o];
        if (noise > threshold) threshold = noise;
        int64_t v = st->level_avg < 0 ? -st->level_avg : st->level_avg;
        if (v > threshold && v > spread * SPREAD_LEVEL && trigger == 0) {
          if (st->level_avg < 0 && st->outer_avg <= OUTER_VETO) {
            st->level_avg = 0;
          } else {
            trigger = st->level_avg < 0 ? -1 : 1;
            st->level_avg = 0;
            st->outer_avg = 0;
            st->triggers++;
          }
        }
      } else {
        st->level_avg = 0;
        st->outer_avg = 0;
      }
    }
    st->trigger[n & (INDEX_RING - 1)] = trigger;
    stats[STAT_GAIN_OFF] += st->slicer_gain[n & (INDEX_RING - 1)] != GAIN_ONE;
  }

  /* phase detector: fourth power in constant modulus, decision directed in LMS */
  int shift = nda_shift[o];
  int64_t q_re = sat_nda(asr(zre + (1 << (shift - 1)), shift));
  int64_t q_im = sat_nda(asr(zim + (1 << (shift - 1)), shift));
  int64_t u = sat_nda(asr(q_re * q_re - q_im * q_im, nda_product[o]));
  int64_t v = sat_nda(asr(q_re * q_im, nda_product[o]));
  int64_t q2 = q_re * q_re + q_im * q_im;
  int nda_gate = !modulus_overload;
  int cross = o == 1 || o == 3;

  /* ring weight of |q|^2 against the mean of the symbols of the same parity */
  int parity = n & 1;
  int64_t mean = st->ring_mean[parity] >> RING_MEAN_SHIFT;
  int ring = cross && st->ring_settled && !held;
  int64_t ring_err = 0, ring_lock = 0;
  if (cross) {
    int k = o == 1 ? 0 : 1, b = 0;
    while (b < ring_bins[k] - 1 && 128 * q2 >= (int64_t)ring_threshold[k][b] * mean) b++;
    int64_t m = (int64_t)ring_mantissa[k][b] * (1 << RING_WEIGHT_POINT);
    ring_err = clamp(asr(-(u * v) * m, ring_shift_table[k][b]), -LOOP_ERR_LIMIT, LOOP_ERR_LIMIT - 1);
    ring_lock = clamp(asr((4 * v * v - u * u) * m, ring_shift_table[k][b]), -LOOP_ERR_LIMIT, LOOP_ERR_LIMIT - 1);
  }

  int64_t lock_input;
  if (!nda_gate)
    lock_input = 0;
  else if (ring)
    lock_input = ring_lock;
  else
    lock_input = (4 * v * v - u * u) * ((int64_t)1 << nda_scale[o]);
  int64_t loop_error;
  if (phase_dd)
    loop_error = overload ? 0
                          : sat(asr(zim * dre - zre * dim, o == QAM1024 ? 5 : 3), 16) * ((int64_t)1 << dd_scale[o]);
  else if (!nda_gate)
    loop_error = 0;
  else if (ring)
    loop_error = ring_err;
  else
    loop_error = -(u * v) * ((int64_t)1 << nda_scale[o]);
  /* a symbol in a level step's hold span with the decision-directed
     detector feeds the loop the mean error E_m of the symbols before it,
     which the tracking needs on a carrier ramp; a self-held symbol feeds
     zero, since a noise burst also self-holds */
  if (phase_dd && !held) st->loop_mean += loop_error - asr(st->loop_mean, LOOP_MEAN_SHIFT);
  if (held) loop_error = phase_dd && st->hold_count != 0 ? asr(before.loop_mean, LOOP_MEAN_SHIFT) : 0;

  /* frequency term: turn of the fourth power from the symbol before, at the
     cross orders of the ring-weighted one and only while the ring is on */
  int quad_gate = !modulus_overload && !held && (!cross || ring);
  int64_t quad_re = 0, quad_im = 0;
  if (quad_gate && ring) {
    quad_re = sat_nda(asr(-ring_lock + (1 << (RING_QUAD_SHIFT - 1)), RING_QUAD_SHIFT));
    quad_im = sat_nda(asr(-4 * ring_err + (1 << (RING_QUAD_SHIFT - 1)), RING_QUAD_SHIFT));
  } else if (quad_gate) {
    quad_re = sat_nda(asr(u * u - 4 * v * v + (1 << (QUAD_SHIFT - 1)), QUAD_SHIFT));
    quad_im = sat_nda(asr(4 * u * v + (1 << (QUAD_SHIFT - 1)), QUAD_SHIFT));
  }
  int64_t freq_error = quad_im * st->quad_re - quad_re * st->quad_im;

  /* loop filter, with the gain of the gear that the previous symbol left */
  int runs = st->carrier_enable && (eq_mode == EQ_CMA || eq_mode == EQ_LMS);
  int64_t advance_before = st->freq_avg;
  int fallback = eq_mode == EQ_CMA && (st->frozen || st->lms_last);
  int to_narrow = 0;
  if (runs) {
    int wide_before = st->gear == GEAR_WIDE;
    gain gn;
    int j;
    if (phase_dd) {
      gn = st->track;
      j = 0;
      stats[STAT_DD]++;
    } else if (st->gear == GEAR_NARROW) {
      gn = st->narrow;
      j = narrow_slow[o];
      /* one shift wider at the cross orders until the narrow gear has run
         SETTLE_SYMBOLS symbols, while it pulls in its start */
      if (st->settle < SETTLE_SYMBOLS && j > 0) j--;
      if (st->settle < TRIAL_WIDE_SYMBOLS && j > 0) j--;
      stats[STAT_NARROW]++;
    } else {
      gn = st->wide;
      j = wide_slow[o];
      stats[STAT_WIDE]++;
    }
    int64_t dp = asr(loop_error * gn.kp_mantissa * ((int64_t)1 << 20), gn.kp_shift + j);
    int64_t di = clamp(asr(loop_error * gn.ki_mantissa * ((int64_t)1 << 20), gn.ki_shift + 2 * j), -STEP_LIMIT,
                       STEP_LIMIT);
    /* offload in LMS only */
    int offloading = st->carrier_track && eq_mode == EQ_LMS;
    int64_t post =
        offloading ? clamp(asr(st->freq, st->offload_shift + OFFLOAD_SLOW), -POST_LIMIT, POST_LIMIT - 1) : 0;
    int64_t df = 0;
    if (eq_mode == EQ_CMA && st->gear == GEAR_WIDE)
      df = clamp(asr(freq_error * freq_mantissa * ((int64_t)1 << 20), freq_shift + freq_slow[o]), -STEP_LIMIT, STEP_LIMIT);
    /* after a fallback f holds in the wide gear */
    if (fallback && st->gear == GEAR_WIDE) {
      di = 0;
      df = 0;
      stats[STAT_FROZEN]++;
    }
    stats[STAT_RING] += ring;
    int64_t advance = FREQ_START_PLAIN ? 0 : st->freq + clamp(asr(dp, 1), -FREQ_LIMIT, FREQ_LIMIT);
    int settle_before = st->settle;
    /* the trial of the narrow gear counts symbols that are not held */
    int in_trial = st->gear == GEAR_NARROW && settle_before < SETTLE_SYMBOLS;
    if (st->carrier_track)
      st->settle += st->settle < SETTLE_SYMBOLS && !(in_trial && held);
    else
      st->settle = 0;
    int64_t freq_before = st->freq;
    st->freq = clamp(st->freq + di + df - post, -FREQ_LIMIT, FREQ_LIMIT);
    if (held) st->slot_fed += st->freq - freq_before + post;
    st->theta = (uint32_t)((uint64_t)st->theta + (uint64_t)dp + (uint64_t)(2 * st->freq));
    if (offloading) {
      *foff_valid = 1;
      *foff = (int)post;
      stats[STAT_POSTS]++;
    }
    if (!held) {
      st->figure = (int32_t)((int64_t)st->figure - asr(st->figure, FIGURE_SHIFT) + lock_input);
      int trial_fail = in_trial && st->settle == SETTLE_SYMBOLS &&
                       (st->figure < NARROW_ENTER || st->figure < advance_before - asr(advance_before, 2));
      /* the narrow gear waits for the band-edge loop to have been open a while */
      if (st->figure >= NARROW_ENTER && st->gear == GEAR_WIDE && st->carrier_track &&
          settle_before == SETTLE_SYMBOLS) {
        st->gear = GEAR_NARROW;
        to_narrow = 1;
        st->settle = 0;
        stats[STAT_TO_NARROW]++;
      } else if (st->gear == GEAR_NARROW && (st->figure < WIDE_ENTER || trial_fail)) {
        /* a trial that ends below the entry figure starts the wait again */
        if (trial_fail) st->settle = 0;
        st->gear = GEAR_WIDE;
        stats[STAT_TO_WIDE]++;
      }
    }
    /* the narrow gear starts from the average phase advance of the wide gear */
    if (wide_before)
      st->freq_avg += asr((FREQ_START_PLAIN ? st->freq : advance) - st->freq_avg, FREQ_AVG_SHIFT);
    else
      st->freq_avg = st->freq;
    /* except where f was held after a fallback */
    if (to_narrow && !phase_dd && !fallback) st->freq = clamp(st->freq_avg, -FREQ_LIMIT, FREQ_LIMIT);
  } else {
    st->freq_avg = st->freq;
  }
  /* the trial keeps the lock figure of the switch in V */
  if (to_narrow)
    st->freq_avg = clamp(st->figure, -ADVANCE_LIMIT, ADVANCE_LIMIT - 1);
  else if (st->gear == GEAR_NARROW && st->settle < SETTLE_SYMBOLS)
    st->freq_avg = advance_before;
  st->quad_re = runs ? quad_re : 0;
  st->quad_im = runs ? quad_im : 0;
  st->frozen = fallback && !to_narrow;
  st->lms_last = eq_mode == EQ_LMS;

  /* mean |q|^2 and its check, on symbols not held */
  if (held) {
    st->ring_count = 0;
    st->ring_settled = 0;
  } else {
    st->ring_mean[parity] = st->ring_mean[parity] - (st->ring_mean[parity] >> RING_MEAN_SHIFT) + q2;
    if (st->ring_count == RING_WINDOW - 1) {
      int64_t now = st->ring_mean[parity] >> RING_MEAN_SHIFT;
      int64_t change = now > st->ring_ref ? now - st->ring_ref : st->ring_ref - now;
      st->ring_settled = change <= (st->ring_ref >> 6) + (st->ring_ref >> 7);
      st->ring_ref = now;
      st->ring_count = 0;
    } else {
      st->ring_count++;
    }
  }
  st->index[n & (INDEX_RING - 1)] = theta_index(st->theta);

  /* held flag of the slot */
  st->held_flag = st->first_of_slot ? held : (st->held_flag | held);
  st->first_of_slot = 0;
  st->slot_symbols++;
  st->slot_held += held;
  st->held_run = held ? st->held_run + 1 : 0;
  stats[STAT_HELD] += held;
  cancel_writes(st, &before, n, cut, foff_valid);

  *z_re = (int)zre;
  *z_im = (int)zim;
  *d_re = dre;
  *d_im = dim;
  *d_hold = held;
  return 1;
}

int eqm_tap(int ch, int k, int part) { return (int)(part ? chans[ch].tap_im[k] : chans[ch].tap_re[k]); }
int eqm_feedback(int ch, int k, int part) { return (int)(part ? chans[ch].fb_im[k] : chans[ch].fb_re[k]); }
int eqm_line(int ch, int i, int part) { return (int)(part ? chans[ch].line[i].im : chans[ch].line[i].re); }
int eqm_dec(int ch, int i, int part) { return part ? chans[ch].dec_im[i] : chans[ch].dec_re[i]; }
int eqm_err(int ch, int i, int part) { return (int)(part ? chans[ch].rot_im[i] : chans[ch].rot_re[i]); }
int eqm_err_ff(int ch, int i, int part) { return (int)(part ? chans[ch].ff_im[i] : chans[ch].ff_re[i]); }
int eqm_index(int ch, int i) { return chans[ch].index[i]; }
int eqm_count(int ch) { return (int)chans[ch].count; }
int eqm_err_mode(int ch, int i) { return chans[ch].err_mode[i]; }
int eqm_avg(int ch) { return (int)chans[ch].avg; }
int eqm_gain(int ch, int i) { return (int)chans[ch].slicer_gain[i]; }
int eqm_gain_track(int ch) { return chans[ch].gain_track; }
int eqm_lms_age(int ch) { return chans[ch].lms_age; }
int eqm_handed(int ch) { return chans[ch].handed; }
long eqm_triggers(int ch) { return chans[ch].triggers; }
int eqm_level_avg(int ch) { return (int)chans[ch].level_avg; }
int eqm_noise_avg(int ch) { return (int)chans[ch].noise_avg; }
int eqm_spread_avg(int ch) { return (int)chans[ch].spread_avg; }
int eqm_spread_last(int ch) { return (int)chans[ch].spread_last; }
int eqm_turn_avg(int ch) { return (int)chans[ch].turn_avg; }
int eqm_loop_mean(int ch) { return (int)chans[ch].loop_mean; }
int eqm_revert(int ch) { return chans[ch].revert; }
int eqm_self_moved(int ch) { return chans[ch].self_moved; }
int eqm_outer_avg(int ch) { return (int)chans[ch].outer_avg; }
int eqm_self_up(int ch) { return chans[ch].self_up; }
int eqm_stat(int which) { return (int)stats[which]; }

/* Phase-loop and hold state, by the field numbers of the testbench */
int eqm_loop(int ch, int field) {
  chan_state *st = &chans[ch];
  switch (field) {
    case 0: return (int)st->theta;
    case 1: return (int)st->freq;
    case 2: return st->gear;
    case 3: return (int)st->figure;
    case 4: return st->hold_count;
    case 5: return st->held_flag;
    case 7: return (int)st->quad_re;
    case 8: return (int)st->quad_im;
    case 9: return (int)st->ring_mean[0];
    case 10: return (int)st->ring_mean[1];
    case 11: return (int)st->ring_ref;
    case 12: return st->ring_count;
    case 13: return st->ring_settled;
    case 14: return st->frozen;
    case 15: return st->lms_last;
    case 16: return (int)st->freq_avg;
    case 17: return st->settle;
    case 18: return (int)st->slot_fed;
    /* every symbol of the slot was held, and so were the four before it,
       whose errors the slot's updates apply */
    default: return st->slot_symbols != 0 && st->held_run >= st->slot_symbols + LMS_DELAY;
  }
}

/* Lock post of the channel's slot as it stands: bit 0 good, bit 1 bad. The
   figure is weighted by order: twice up to 64-QAM, 1.5 times at 128-QAM. A
   slot in LMS with the phase loop posts bad while the gear is wide. A bad
   post is never good, so with eq_enter above eq_exit a figure between the
   two is bad. */
int eqm_lock(int ch, int enter, int exit_threshold) {
  chan_state *st = &chans[ch];
  int64_t power = st->avg >> AVG_SHIFT, figure;
  int o = order_index(st->order);
  figure = o <= 2 ? 2 * power : o == 3 ? power + (power >> 1) : o == QAM1024 ? power >> LOCK_WEIGHT_SHIFT_1024 : power;
  if (st->slot_symbols != 0 && st->held_run >= st->slot_symbols + LMS_DELAY) stats[STAT_HELD_SLOTS]++;
  if (st->held_flag) return 0;
  int lms = st->eq_mode == EQ_LMS;
  int good = figure < enter && ((st->gear == GEAR_NARROW && st->settle == SETTLE_SYMBOLS) || (lms && !st->carrier_enable));
  int wide_bad = lms && st->carrier_enable && st->gear == GEAR_WIDE;
  int bad = figure > exit_threshold || wide_bad;
  stats[STAT_WIDE_BAD] += wide_bad && figure <= exit_threshold;
  stats[STAT_SWAPPED_BAD] += good && figure > exit_threshold;
  return (good && !bad) | (bad << 1);
}

#ifdef __cplusplus
}
#endif
