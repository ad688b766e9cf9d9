#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dh_model.h"

#define HISTORY 256
#define QUEUE 1024
#define SINC_HALF 24

/* STAGE STATE */
typedef struct {
  int active;
  int stage, chan;
  dh_stage_cfg_t cfg;
  dh_stage_cfg_t next_cfg; /* takes effect at the next epoch */
  int has_next;
  int epoch;
  long inputs;
  double in_re[HISTORY], in_im[HISTORY];
  double out_re[QUEUE], out_im[QUEUE];
  int head, tail;

  /* decimator cascade: one history per halfband */
  double hb_re[2][HISTORY], hb_im[2][HISTORY];
  long hb_count[2];

  /* interpolator */
  long pending; /* outputs produced */

  /* derotator */
  double carrier_phase;
  long theta;

  /* AGC: log2 gain in Q4.20, short and tracking windows, updates since a jump */
  long gain;
  unsigned long long short_power, long_power;
  int short_count, long_count;
  int updates;
  unsigned long long step_power; /* level-step window and its state */
  int step_count, step_state;
  long level;     /* average of the short-window errors, E */
  int ramp_limit; /* ramp updates limited to 0.25 dB, R */
  long applied;   /* applied setpoint Sa, zero until loaded */
  int quiet;      /* gear updates in IDLE since the last hold, Q */
  long rise_sum, fall_sum; /* step sums U and D, zero outside IDLE */
  int age;        /* gear updates with |E| at 0.28 dB or more on one side, to 15, A */
  int pooled;     /* the last held jump rested on a whole short window, P */
  long held_events[6]; /* step jumps, held gear jumps, reacquires, level changes, setpoint moves, late moves */

  /* comparison */
  double design_re[QUEUE], design_im[QUEUE];
  int design_head, design_tail;
  double error_energy, signal_energy, worst;
  long compared, missing, mismatches;
} stage_t;

static stage_t stages[DH_STAGE_COUNT][DH_MAX_CHANNELS];

static void match(stage_t *s);

static const char *stage_names[DH_STAGE_COUNT] = {"decim", "interp", "derot", "mf", "agc"};

static void queue_output(stage_t *s, double re, double im) {
  s->out_re[s->tail] = re;
  s->out_im[s->tail] = im;
  s->tail = (s->tail + 1) % QUEUE;
}

static void stage_restart(stage_t *s) {
  dh_stage_cfg_t cfg = s->has_next ? s->next_cfg : s->cfg;
  int stage = s->stage, chan = s->chan;
  double error = s->error_energy, signal = s->signal_energy, worst = s->worst;
  long compared = s->compared, missing = s->missing, mismatches = s->mismatches;
  long held_events[6];
  memcpy(held_events, s->held_events, sizeof held_events);
  memset(s, 0, sizeof *s);
  memcpy(s->held_events, held_events, sizeof held_events);
  s->stage = stage;
  s->chan = chan;
  s->cfg = cfg;
  s->active = 1;
  s->error_energy = error;
  s->signal_energy = signal;
  s->worst = worst;
  s->compared = compared;
  s->missing = missing;
  s->mismatches = mismatches;
}

/* Failures of channels cleared by a block reset, kept for the final report. */
static long cleared_failures[DH_STAGE_COUNT];

/* AGC inputs behind a slot end whose last token has not left the AGC. The
   gain update reads SETPOINT only then, so the samples of the next slot wait
   for it. The waits sit outside the stage state, which a restart clears. */
typedef struct {
  int slot_end; /* else a sample */
  int epoch;
  double re, im;
} agc_input_t;

typedef struct {
  agc_input_t input[QUEUE];
  int head, tail;
} agc_wait_t;

static agc_wait_t agc_waits[DH_MAX_CHANNELS];

void dh_stage_clear(int stage, int chan) {
  stage_t *s = &stages[stage][chan];
  if (s->active) cleared_failures[stage] += s->mismatches + s->missing;
  memset(s, 0, sizeof(stage_t));
  if (stage == DH_STAGE_AGC) agc_waits[chan].head = agc_waits[chan].tail = 0;
}

/* A channel that already runs takes the new settings at its next epoch, so
   tokens still in flight from before its restart keep the old ones. */
void dh_stage_setup(int stage, int chan, const dh_stage_cfg_t *cfg) {
  stage_t *s = &stages[stage][chan];
  if (s->active) {
    s->next_cfg = *cfg;
    s->has_next = 1;
    return;
  }
  memset(s, 0, sizeof *s);
  s->stage = stage;
  s->chan = chan;
  s->cfg = *cfg;
  stage_restart(s);
  if (stage == DH_STAGE_AGC) agc_waits[chan].head = agc_waits[chan].tail = 0;
}

/* DECIMATOR, BIT-EXACT */
static const int hb1_a[6] = {20556, -6004, 2747, -1270, 515, -160};
static const int hb2_b[8] = {20733, -6450, 3376, -1951, 1127, -617, 304, -138};

static long long round_half_up(long long v, int s) {
  long long shifted = v + (1ll << (s - 1));
  return shifted >= 0 ? shifted >> s : -((-shifted + (1ll << s) - 1) >> s);
}

static int low12(double v) {
  int x = (int)v & 0xFFF;
  return (x ^ 0x800) - 0x800;
}

static long long halfband_sum(const double *history, int centre, const int *coef, int pairs) {
  long long sum = 32768ll * (long long)history[centre];
  for (int k = 1; k <= pairs; k++)
    sum += (long long)coef[k - 1] * ((long long)history[centre - (2 * k - 1)] + (long long)history[centre + (2 * k - 1)]);
  return sum;
}

static void decim_exact_push(stage_t *s, double re, double im) {
  int xr = low12(re), xi = low12(im);
  if (s->cfg.invert) xi = -xi;
  long n = s->hb_count[0]++;
  memmove(s->hb_re[0] + 1, s->hb_re[0], sizeof(double) * (HISTORY - 1));
  memmove(s->hb_im[0] + 1, s->hb_im[0], sizeof(double) * (HISTORY - 1));
  s->hb_re[0][0] = xr;
  s->hb_im[0][0] = xi;

  if (s->cfg.decim == 1) {
    queue_output(s, 4.0 * xr, 4.0 * xi);
    return;
  }
  if (n % 2 != 1) return;

  /* u[j] from x[2j+1-i], i = 0..22: history index i */
  double ur = (double)round_half_up(halfband_sum(s->hb_re[0], 11, hb1_a, 6), 14);
  double ui = (double)round_half_up(halfband_sum(s->hb_im[0], 11, hb1_a, 6), 14);
  if (s->cfg.decim == 2) {
    queue_output(s, ur, ui);
    return;
  }

  /* D = 4: y[g] on x[4g+3] from u[2g-i], i = 0..30, so u[2g+1] waits */
  long j = s->hb_count[1]++;
  if (j % 2 == 1) {
    double *hr = s->hb_re[1], *hi = s->hb_im[1];
    long long yr = round_half_up(halfband_sum(hr, 15, hb2_b, 8), 16);
    long long yi = round_half_up(halfband_sum(hi, 15, hb2_b, 8), 16);
    queue_output(s, (double)yr, (double)yi);
  }
  memmove(s->hb_re[1] + 1, s->hb_re[1], sizeof(double) * (HISTORY - 1));
  memmove(s->hb_im[1] + 1, s->hb_im[1], sizeof(double) * (HISTORY - 1));
  s->hb_re[1][0] = ur;
  s->hb_im[1][0] = ui;
}

/* DECIMATOR */
static int halfband(stage_t *s, int level, double *re, double *im) {
  double *hr = s->hb_re[level], *hi = s->hb_im[level];
  memmove(hr + 1, hr, sizeof(double) * (HISTORY - 1));
  memmove(hi + 1, hi, sizeof(double) * (HISTORY - 1));
  hr[0] = *re;
  hi[0] = *im;
  long count = s->hb_count[level]++;
  if ((count & 1) != s->cfg.decim_phase) return 0;
  double sr = 0, si = 0;
  for (int k = 0; k < s->cfg.hb_taps; k++) {
    sr += s->cfg.hb_coef[k] * hr[k];
    si += s->cfg.hb_coef[k] * hi[k];
  }
  *re = sr;
  *im = si;
  return 1;
}

static void decim_push(stage_t *s, double re, double im) {
  if (s->cfg.invert) im = -im;
  int levels = s->cfg.decim == 4 ? 2 : s->cfg.decim == 2 ? 1 : 0;
  for (int level = 0; level < levels; level++)
    if (!halfband(s, level, &re, &im)) return;
  queue_output(s, re * s->cfg.gain, im * s->cfg.gain);
}

/* INTERPOLATOR AT A FIXED STEP */
/* The reference interpolant is the band-limited value of the input at the
   instant where the modulo-1 counter wraps, from a Kaiser-windowed sinc. */
static double kaiser(double x) {
  double beta = 8.0, arg = 1 - x * x;
  if (arg <= 0) return 0;
  double num = 1, den = 1, term = 1, half = beta * sqrt(arg) / 2, half0 = beta / 2;
  double t0 = 1;
  for (int k = 1; k < 30; k++) {
    term *= (half / k) * (half / k);
    t0 *= (half0 / k) * (half0 / k);
    num += term;
    den += t0;
  }
  return num / den;
}

/* Output k sits at input position k / step - 1 and the first is k = -4;
   samples before the first one count as zero. */
#define INTERP_FIRST (-4)

static void interp_emit(stage_t *s) {
  for (;;) {
    long k = s->pending + INTERP_FIRST;
    double when = k / s->cfg.step - 1.0;
    if (when + SINC_HALF > s->inputs - 1) return;
    double re = 0, im = 0;
    long base = (long)floor(when);
    for (long n = base - SINC_HALF + 1; n <= base + SINC_HALF; n++) {
      if (n < 0) continue;
      double x = when - n, w = x == 0 ? 1 : sin(M_PI * x) / (M_PI * x);
      w *= kaiser(x / SINC_HALF);
      long slot = s->inputs - 1 - n;
      if (slot >= HISTORY) continue;
      re += w * s->in_re[slot];
      im += w * s->in_im[slot];
    }
    queue_output(s, re * s->cfg.gain, im * s->cfg.gain);
    s->pending++;
  }
}

static void interp_push(stage_t *s, double re, double im) {
  memmove(s->in_re + 1, s->in_re, sizeof(double) * (HISTORY - 1));
  memmove(s->in_im + 1, s->in_im, sizeof(double) * (HISTORY - 1));
  s->in_re[0] = re;
  s->in_im[0] = im;
  s->inputs++;
  interp_emit(s);
}

/* INTEGER HELPERS */
static long long floor_shift(long long v, int s) { return v >= 0 ? v >> s : -((-v + (1ll << s) - 1) >> s); }

static long sat16(long long v) { return (long)(v > 32767 ? 32767 : v < -32768 ? -32768 : v); }

/* AGC, BIT-EXACT */
/* Log2 with 10 fraction bits: the 9 bits below the leading one rounded to 8. */
static long agc_log(unsigned long long v) {
  if (!v) return 0;
  int p = 63 - __builtin_clzll(v);
  int t = p >= 9 ? (int)((v >> (p - 9)) & 511) : (int)((v << (9 - p)) & 511);
  int r = (t + 1) >> 1;
  return 1024L * p + lround(1024.0 * log2(1.0 + r / 256.0));
}

enum { AGC_IDLE, AGC_DETECT, AGC_SETTLE, AGC_DROP };

static long agc_setpoint_of(const stage_t *s) { return s->cfg.agc_setpoint ? s->cfg.agc_setpoint : 1; }

/* Effective setpoint Se: the applied setpoint, or S before it is loaded */
static long agc_effective(const stage_t *s) { return s->applied ? s->applied : agc_setpoint_of(s); }

/* n with 4^n the first power of four at or above the setpoint */
static int agc_exponent(long setpoint) {
  int n = 0;
  while (n < 8 && (1L << (2 * n)) < setpoint) n++;
  return n;
}

/* Out-of-window magnitude: 2^(7 + n), at most the rail's limit. */
static long agc_window(long setpoint) {
  int n = agc_exponent(setpoint);
  return 7 + n >= 15 ? 32767 : 1L << (7 + n);
}

/* Output rail magnitude rounded to units of 2^n, at most 127 */
static long agc_coarse(long rail, int n) {
  long m = labs(rail), r = n ? (m + (1L << (n - 1))) >> n : m;
  return r > 127 ? 127 : r;
}

/* Low magnitude: both rails below about 8 sqrt(S), a quarter of the RMS
   magnitude that the setpoint asks for. */
static long agc_low(long setpoint) {
  int p = 63 - __builtin_clzll((unsigned long long)setpoint);
  int f = (int)((8 * setpoint) >> p) - 8, j = 8 * (p % 2) + f;
  long root = lround(32.0 * sqrt((1.0 + (j % 8 + 0.5) / 8.0) * (double)(1 << (j / 8))));
  return (root << (p / 2)) / 4;
}

static void agc_push(stage_t *s, double re, double im) {
  long long xr = (long long)re, xi = (long long)im;
  int i = (int)(s->gain >> 20); /* signed integer part, -8 .. 7 */
  int m = (int)((s->gain >> 12) & 255);
  long long mant = llround(16384.0 * pow(2.0, (m + 0.5) / 256.0));
  int shift = 14 - i;
  long yr = sat16(floor_shift(xr * mant + (1ll << (shift - 1)), shift));
  long yi = sat16(floor_shift(xi * mant + (1ll << (shift - 1)), shift));
  queue_output(s, (double)yr, (double)yi);
  unsigned long long power = (unsigned long long)(xr * xr + xi * xi);
  s->short_power += power;
  s->short_count++;

  long limit = agc_window(agc_effective(s)), low_limit = agc_low(agc_effective(s));
  int out = labs(yr) >= limit || labs(yi) >= limit, low = labs(yr) < low_limit && labs(yi) < low_limit;
  int armed = s->step_state == AGC_IDLE && s->updates >= 1, run_armed = armed && s->gain < 8388607;

  /* step sums on the coarse output power, in units of the setpoint's power */
  int n = agc_exponent(agc_effective(s));
  long base = (agc_effective(s) << 10) >> (2 * n);
  long cr = agc_coarse(yr, n), ci = agc_coarse(yi, n), level = cr * cr + ci * ci;
  int band = (int)((s->cfg.agc_ratio >> 22) & 3);
  long rise_limit = base * (band == 3 ? 12 : band == 2 ? 24 : 28);
  long fall_limit = base * (band == 3 ? 10 : band == 2 ? 12 : 16);
  long rise = s->rise_sum + level - 2 * base, fall = s->fall_sum + ((5 * base) >> 4) - level;
  int rise_detect = armed && rise >= rise_limit, fall_detect = run_armed && fall >= fall_limit;
  long rise_kept = armed && rise > 0 ? rise : 0, fall_kept = run_armed && fall > 0 ? fall : 0;
  s->rise_sum = 0;
  s->fall_sum = 0;

  if (s->step_state == AGC_IDLE) {
    if ((armed && out) || rise_detect || fall_detect) {
      s->step_state = AGC_DETECT;
      if (fall_detect && low) {
        s->step_power += power; /* the low run carries on */
        s->step_count++;
      } else {
        s->step_power = power;
        s->step_count = 1;
      }
    } else {
      s->rise_sum = rise_kept;
      s->fall_sum = fall_kept;
      if (run_armed && low) {
        s->step_power += power;
        if (++s->step_count == 16) {
          s->step_state = AGC_DROP;
          s->rise_sum = s->fall_sum = 0;
        }
      } else {
        s->step_power = 0;
        s->step_count = 0;
      }
    }
  } else if (s->step_state == AGC_DROP && !low) {
    s->step_state = AGC_IDLE;
    s->step_power = 0;
    s->step_count = 0;
  } else {
    s->step_power += power;
    s->step_count++;
  }
}

/* Loop shift of a tracking update: 0 right after a jump, then a ramp that
   ends at the programmed shift. */
static int agc_loop_shift(int updates, int agc_shift) {
  if (updates == 0) return 0;
  int v = updates - 2 > 1 ? updates - 2 : 1, k = 0;
  while ((2 << k) <= v) k++;
  if (k < 1) k = 1;
  return k < agc_shift ? k : agc_shift;
}

static long long agc_clamp(stage_t *s, long long g) {
  g = g > 8388607 ? 8388607 : g < -8388608 ? -8388608 : g;
  if (g == 8388607 || g == -8388608) s->step_state = AGC_IDLE;
  return g;
}

/* Level-step rules first, then the gears. */
static void agc_update(stage_t *s, int epoch) {
  if (epoch != s->epoch) return;
  long setpoint = agc_setpoint_of(s), effective = agc_effective(s);
  long target = agc_log((unsigned long long)effective) + 10240 - (long)floor_shift(s->gain, 9);

  long step_error = target - (agc_log(s->step_power) - agc_log((unsigned long long)s->step_count));
  int pending = (s->step_state == AGC_DETECT && s->step_count >= 8) || s->step_state == AGC_DROP;
  int further = s->step_state == AGC_SETTLE && s->step_count >= 16 && labs(step_error) >= 2048;
  int settling = s->step_state == AGC_SETTLE;
  if (pending || further) {
    s->held_events[0]++;
    s->step_state = AGC_SETTLE;
    s->gain = (long)agc_clamp(s, s->gain + (long long)step_error * 512);
    s->updates = 0;
    s->level = 0;
    s->age = 0;
    s->pooled = 0;
    s->quiet = 0;
    s->ramp_limit = 1;
    s->applied = effective;
    s->short_power = s->long_power = s->step_power = 0;
    s->short_count = s->long_count = s->step_count = 0;
    return;
  }
  if (s->step_state == AGC_DETECT) return;

  if (s->short_count >= 64) {
    long short_error = target - (agc_log(s->short_power) - agc_log((unsigned long long)s->short_count));
    unsigned long long long_power = s->long_power + s->short_power;
    int long_count = s->long_count + s->short_count;
    long long_error = target - (agc_log(long_power) - agc_log((unsigned long long)long_count));
    int window = 64 << (s->updates < 6 ? s->updates : 6);
    int idle = s->step_state == AGC_IDLE;
    int average_shift = s->cfg.agc_ratio >= (1L << 23) ? 2 : 3;
    long level = idle && s->updates >= 1 ? s->level + (long)floor_shift(short_error - s->level, average_shift) : 0;
    long long g = s->gain;
    long applied = effective;
    int jump = 0, held = 0, moved = 0, written = 1;
    /* a level change or reacquire whose average has stood at 0.28 dB or more,
       on one side, for more than 12 updates is late and moves the gain by
       0.5 dB at most */
    int age = idle && s->updates >= 1 && labs(level) >= 96 && (level < 0) == (s->level < 0)
                  ? (s->age < 15 ? s->age + 1 : 15)
                  : 0;
    int reacquire = long_count >= window && s->updates >= 6 && labs(long_error) >= 384;

    if (labs(short_error) >= 2048) {
      g += (long long)short_error * 512;
      held = s->updates >= 1 || s->step_state == AGC_SETTLE;
      s->held_events[1] += held;
      s->ramp_limit = held;
      s->pooled = 1;
      s->updates = 0;
      long_power = 0;
      long_count = 0;
      level = 0;
      jump = 1;
    } else if (age > 12 && (reacquire || labs(level) >= 512)) {
      long long move = (long long)(reacquire ? long_error : short_error) * 512;
      g += move > 87082 ? 87082 : move < -87082 ? -87082 : move;
      if (long_count >= window) {
        long_power = 0;
        long_count = 0;
      }
      level = 0;
      moved = 1;
      s->held_events[5]++;
    } else if (reacquire) {
      g += (long long)long_error * 512;
      held = 1;
      s->held_events[2]++;
    } else if (idle && s->updates >= 1 && labs(level) >= 512) {
      g += (long long)short_error * 512;
      held = 1;
      s->held_events[3]++;
    } else if (long_count >= window) {
      long long move = floor_shift((long long)long_error * 512, agc_loop_shift(s->updates, s->cfg.agc_shift));
      if (s->ramp_limit && s->updates >= 1) move = move > 43541 ? 43541 : move < -43541 ? -43541 : move;
      else if (s->ramp_limit && s->pooled) move = move > 87082 ? 87082 : move < -87082 ? -87082 : move;
      g += move;
      if (s->updates < 65535) s->updates++;
      long_power = 0;
      long_count = 0;
    } else if (idle && s->quiet == 15 && s->applied && s->applied != setpoint) {
      /* setpoint move of one eighth, with the gain moved by the same log step */
      long step = s->applied / 8 > 1 ? s->applied / 8 : 1;
      applied = setpoint > s->applied ? (s->applied + step < setpoint ? s->applied + step : setpoint)
                                      : (s->applied - step > setpoint ? s->applied - step : setpoint);
      g += (long long)(agc_log((unsigned long long)applied) - agc_log((unsigned long long)s->applied)) * 512;
      moved = 1;
      s->held_events[4]++;
    } else {
      written = 0;
    }

    /* reacquire and level change: held jumps that restart the ramp */
    if (held && !jump) {
      s->ramp_limit = 1;
      s->pooled = 1;
      s->updates = 0;
      long_power = 0;
      long_count = 0;
      level = 0;
    }
    if (s->step_state == AGC_SETTLE && !jump) s->step_state = AGC_IDLE;
    if ((held || moved) && s->step_state == AGC_IDLE) {
      /* a held gear jump in SETTLE leaves the step window to the SETTLE rules */
      s->step_state = AGC_SETTLE;
      s->step_power = 0;
      s->step_count = 0;
    }
    s->level = level;
    s->age = held || moved || jump ? 0 : age;
    s->applied = applied;
    s->gain = (long)(written ? agc_clamp(s, g) : g);
    s->quiet = idle && s->step_state == AGC_IDLE ? (s->quiet < 15 ? s->quiet + 1 : 15) : 0;
    s->long_power = long_power;
    s->long_count = long_count;
    s->short_power = 0;
    s->short_count = 0;
  }
  if (settling && (s->step_count >= 16 || s->step_state == AGC_IDLE)) {
    s->step_power = 0;
    s->step_count = 0;
  }
  if (s->step_state != AGC_IDLE) s->rise_sum = s->fall_sum = 0;
}

/* DEROTATOR, OPEN LOOP, BIT-EXACT */
static void derot_exact_push(stage_t *s, double re, double im) {
  long theta = s->theta;
  long index = (long)(floor_shift(theta + (1 << 13), 14) & 1023);
  int quadrant = (int)(index >> 8), j = (int)(index & 255);
  long sq = lround(32767.0 * sin(2 * M_PI * j / 1024.0)), cq = lround(32767.0 * cos(2 * M_PI * j / 1024.0));
  long c, d;
  switch (quadrant) {
    case 0: c = cq; d = sq; break;
    case 1: c = -sq; d = cq; break;
    case 2: c = -cq; d = -sq; break;
    default: c = sq; d = -cq; break;
  }
  long long xr = (long long)re, xi = (long long)im;
  long yr = sat16(floor_shift(xr * c + xi * d + (1 << 14), 15));
  long yi = sat16(floor_shift(xi * c - xr * d + (1 << 14), 15));
  queue_output(s, (double)yr, (double)yi);
  s->theta = (theta + s->cfg.carrier_word) & 0xFFFFFF;
}

/* DEROTATOR, OPEN LOOP */
static void derot_push(stage_t *s, double re, double im) {
  double c = cos(-2 * M_PI * s->carrier_phase), d = sin(-2 * M_PI * s->carrier_phase);
  queue_output(s, (re * c - im * d) * s->cfg.gain, (re * d + im * c) * s->cfg.gain);
  s->carrier_phase += s->cfg.carrier_step;
  s->carrier_phase -= floor(s->carrier_phase);
}

/* MATCHED FILTER */
static long round_shift(long long sum, int shift) {
  long long y = (sum + (1ll << (shift - 1))) >> shift;
  return (long)(y > 32767 ? 32767 : y < -32768 ? -32768 : y);
}

static void mf_push(stage_t *s, double re, double im) {
  memmove(s->in_re + 1, s->in_re, sizeof(double) * (HISTORY - 1));
  memmove(s->in_im + 1, s->in_im, sizeof(double) * (HISTORY - 1));
  s->in_re[0] = re;
  s->in_im[0] = im;

  /* y = sat16(floor((sum h[k] x[n-k] + 2^14) / 2^15)) on each rail */
  if (s->cfg.exact) {
    long long sr = 0, si = 0;
    for (int k = 0; k < 41; k++) {
      int h = s->cfg.mf_int[k < 20 ? k : 40 - k];
      sr += (long long)h * (long long)s->in_re[k];
      si += (long long)h * (long long)s->in_im[k];
    }
    queue_output(s, (double)round_shift(sr, 15), (double)round_shift(si, 15));
    return;
  }
  double sr = 0, si = 0;
  for (int k = 0; k < s->cfg.mf_taps; k++) {
    sr += s->cfg.mf_coef[k] * s->in_re[k];
    si += s->cfg.mf_coef[k] * s->in_im[k];
  }
  queue_output(s, sr * s->cfg.gain, si * s->cfg.gain);
}

/* STREAM INTERFACE */
static void stage_take(stage_t *s, int stage, int epoch, double re, double im);

static void agc_wait(stage_t *s, int slot_end, int epoch, double re, double im) {
  agc_wait_t *w = &agc_waits[s->chan];
  int next = (w->tail + 1) % QUEUE;
  if (next == w->head) {
    if (s->missing++ == 0)
      printf("trace agc channel %d: more than %d inputs wait for a slot's last token to leave\n", s->chan, QUEUE - 1);
    return;
  }
  agc_input_t *in = &w->input[w->tail];
  in->slot_end = slot_end;
  in->epoch = epoch;
  in->re = re;
  in->im = im;
  w->tail = next;
}

void dh_stage_push(int stage, int chan, int epoch, double re, double im) {
  stage_t *s = &stages[stage][chan];
  if (!s->active) return;
  if (stage == DH_STAGE_AGC && agc_waits[chan].head != agc_waits[chan].tail) {
    agc_wait(s, 0, epoch, re, im);
    return;
  }
  stage_take(s, stage, epoch, re, im);
}

/* The AGC's slot end waits for the slot's last token to leave. */
void dh_stage_slot_end(int stage, int chan, int epoch) {
  stage_t *s = &stages[stage][chan];
  if (stage != DH_STAGE_AGC || !s->active) return;
  agc_wait(s, 1, epoch, 0, 0);
}

/* The gain update of the oldest waiting slot end with the SETPOINT of the
   cycle before its last token left, then the samples behind it. A slot
   whose end came before the model was set up has nothing waiting. */
void dh_stage_slot_exit(int stage, int chan, int epoch, int setpoint) {
  stage_t *s = &stages[stage][chan];
  agc_wait_t *w = &agc_waits[chan];
  if (stage != DH_STAGE_AGC || !s->active || w->head == w->tail) return;
  agc_input_t end = w->input[w->head];
  w->head = (w->head + 1) % QUEUE;
  if (end.epoch != epoch && s->missing++ == 0)
    printf("trace agc channel %d: slot end of epoch %d left the AGC as epoch %d\n", chan, end.epoch, epoch);
  s->cfg.agc_setpoint = setpoint;
  agc_update(s, end.epoch);
  while (w->head != w->tail && !w->input[w->head].slot_end) {
    agc_input_t *in = &w->input[w->head];
    w->head = (w->head + 1) % QUEUE;
    stage_take(s, stage, in->epoch, in->re, in->im);
  }
}

static void stage_take(stage_t *s, int stage, int epoch, double re, double im) {
  if (epoch != s->epoch) {
    stage_restart(s);
    s->epoch = epoch;
  }
  switch (stage) {
    case DH_STAGE_DECIM:
      if (s->cfg.exact)
        decim_exact_push(s, re, im);
      else
        decim_push(s, re, im);
      break;
    case DH_STAGE_INTERP: interp_push(s, re, im); break;
    case DH_STAGE_DEROT:
      if (s->cfg.exact)
        derot_exact_push(s, re, im);
      else
        derot_push(s, re, im);
      break;
    case DH_STAGE_AGC: agc_push(s, re, im); break;
    default: mf_push(s, re, im); break;
  }
  match(s);
}

int dh_stage_next(int stage, int chan, double *re, double *im) {
  stage_t *s = &stages[stage][chan];
  if (s->head == s->tail) return 0;
  *re = s->out_re[s->head];
  *im = s->out_im[s->head];
  s->head = (s->head + 1) % QUEUE;
  return 1;
}

/* Pairs the design's outputs with the model's in order. The model may lag
   because its interpolator looks ahead, so both sides queue. */
static void match(stage_t *s) {
  while (s->head != s->tail && s->design_head != s->design_tail) {
    double er = s->design_re[s->design_head] - s->out_re[s->head];
    double ei = s->design_im[s->design_head] - s->out_im[s->head];
    double energy = er * er + ei * ei;
    double re = s->out_re[s->head], im = s->out_im[s->head];
    s->head = (s->head + 1) % QUEUE;
    s->design_head = (s->design_head + 1) % QUEUE;
    s->compared++;
    if (getenv("DH_TRACE_DUMP") && s->stage == atoi(getenv("DH_TRACE_DUMP")) && s->chan == 0 && s->compared < 400)
      fprintf(stderr, "dump %ld %g %g %g %g\n", s->compared, s->design_re[(s->design_head + QUEUE - 1) % QUEUE],
              s->design_im[(s->design_head + QUEUE - 1) % QUEUE], re, im);
    if (s->compared <= s->cfg.settle) continue;
    s->error_energy += energy;
    s->signal_energy += re * re + im * im;
    if (energy > s->worst) s->worst = energy;
    if (energy > 0 && s->cfg.exact && s->mismatches++ < 5)
      printf("trace %s channel %d: output %ld is (%g, %g), model (%g, %g)\n", stage_names[s->stage], s->chan,
             s->compared, re + er, im + ei, re, im);
  }
}

int dh_stage_compare(int stage, int chan, int epoch, double re, double im) {
  stage_t *s = &stages[stage][chan];
  if (!s->active || epoch != s->epoch) return 1;
  int next = (s->design_tail + 1) % QUEUE;
  if (next == s->design_head) {
    s->missing++;
    return 0;
  }
  s->design_re[s->design_tail] = re;
  s->design_im[s->design_tail] = im;
  s->design_tail = next;
  match(s);
  return 1;
}

/* Relative error power in dB of every active channel against the limit;
   returns the number of channels that fail. */
int dh_stage_report(int stage, double limit_db) {
  int failed = 0, active = 0;
  for (int c = 0; c < DH_MAX_CHANNELS; c++) {
    stage_t *s = &stages[stage][c];
    if (!s->active) continue;
    active++;
    double ratio = s->signal_energy > 0 ? 10 * log10(s->error_energy / s->signal_energy + 1e-30) : 0;
    int waiting = (s->design_tail - s->design_head + QUEUE) % QUEUE;
    int ok = s->compared > s->cfg.settle && s->missing == 0 && waiting < QUEUE / 2 && s->signal_energy > 0 &&
             (s->cfg.exact ? s->mismatches == 0 : ratio <= limit_db);
    if (s->cfg.exact) printf("trace %s channel %d: bit-exact stage, %ld outputs differ\n", stage_names[stage], c, s->mismatches);
    if (stage == DH_STAGE_AGC)
      printf("trace agc channel %d: model took %ld step jumps, %ld held gear jumps, %ld reacquires, %ld level changes, "
             "%ld setpoint moves and %ld late moves\n",
             c, s->held_events[0], s->held_events[1], s->held_events[2], s->held_events[3], s->held_events[4],
             s->held_events[5]);
    printf("trace %s channel %d: %ld outputs compared, %d waiting, %ld lost, error %.1f dB (limit %.1f dB), %s\n",
           stage_names[stage], c, s->compared, waiting, s->missing, ratio, limit_db, ok ? "pass" : "FAIL");
    failed += !ok;
  }
  if (cleared_failures[stage]) {
    printf("trace %s: %ld outputs differed or were lost before a block reset\n", stage_names[stage],
           cleared_failures[stage]);
    failed++;
  }
  if (!active) {
    printf("trace %s: no channel has a model of this stage, so the trace cannot run\n", stage_names[stage]);
    failed = 1;
  }
  return failed;
}
