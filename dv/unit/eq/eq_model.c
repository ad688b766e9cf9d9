#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CHANNELS 8
#define NUM_TAPS 32
#define CENTRE_TAP 16
#define FB_FIRST 24
#define LMS_DELAY 4
#define LINE_LEN 42
#define DEC_RING 16
#define POWER_MAX ((1 << 20) - 1)
#define AVG_SHIFT 8
#define AVG_FRESH ((int64_t)0xFFFF << AVG_SHIFT)

enum { EQ_HOLD = 0, EQ_CMA = 1, EQ_LMS = 2 };

typedef struct {
  int64_t re, im;
} cpx;

typedef struct {
  int64_t tap_re[NUM_TAPS], tap_im[NUM_TAPS];
  cpx line[LINE_LEN];
  int dec_re[DEC_RING], dec_im[DEC_RING];
  int64_t err_re[LMS_DELAY], err_im[LMS_DELAY];
  int err_mode[LMS_DELAY];
  unsigned count;
  int64_t avg; /* decision error power average, times 2^AVG_SHIFT */
  /* settings of the current slot */
  int order, dfe, eq_mode, cma_step, lms_step;
} chan_state;

static chan_state chans[MAX_CHANNELS];

/* Events of the whole run, for the testbench's coverage checks */
enum { STAT_SKIPPED, STAT_FB_CLEARS, STAT_OVERLOADS, STAT_COUNT };
static long stats[STAT_COUNT];

static const int level_limit[5] = {3, 5, 7, 11, 15};
static const int corner_limit[5] = {3, 3, 7, 7, 15};
static const int64_t cma_radius[5] = {211, 419, 928, 1762, 3795};
static const int cma_shift[5] = {8, 9, 10, 11, 12};
static const int64_t overload_modulus[5] = {39, 62, 142, 227, 539};
static const int step_lms[5] = {12, 13, 14, 15, 16};
static const int nda_shift[5] = {5, 5, 6, 7, 7};

static int64_t sat(int64_t v, int bits) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
  int64_t lo = -((int64_t)1 << (bits - 1));
  return v > hi ? hi : (v < lo ? lo : v);
}

/* Arithmetic right shift, rounding toward minus infinity. */
static int64_t asr(int64_t v, int n) {
  return v >= 0 ? (v >> n) : -((-v + ((int64_t)1 << n) - 1) >> n);
}

static int64_t sat_nda(int64_t v) { return v > 127 ? 127 : (v < -127 ? -127 : v); }

static int order_index(int order) { return (order >= 0 && order <= 4) ? order : 4; }

void eqm_reset(int ch) {
  memset(&chans[ch], 0, sizeof(chans[ch]));
  chans[ch].order = 4;
  chans[ch].tap_re[CENTRE_TAP] = 1 << 18;
  chans[ch].avg = AVG_FRESH;
}

static cpx level_to_sample(int re, int im) {
  cpx s = {(int64_t)re * 512, (int64_t)im * 512};
  return s;
}

static int clamp_level(int v, int limit) { return v > limit ? limit : (v < -limit ? -limit : v); }

static int64_t rough_mag(int64_t v) { return v >= 0 ? v : -v - 1; }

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

/* Regressor of one tap for the symbol whose count is n, lagged by lag symbols. */
static cpx regressor(chan_state *st, int k, int lag, unsigned n, int dfe, int feedback, int skip_newest) {
  cpx zero = {0, 0};
  if (dfe && k >= FB_FIRST) {
    if (!feedback) return zero;
    if (skip_newest && k == FB_FIRST) return zero;
    unsigned idx = (n - 1 - lag - (unsigned)(k - FB_FIRST)) & (DEC_RING - 1);
    return level_to_sample(st->dec_re[idx], st->dec_im[idx]);
  }
  return st->line[k + 2 * lag];
}

/* Step shift of the mode: a non-zero field replaces the built-in shift. */
static int step_of(int o, int eq_mode, int cma_step, int lms_step) {
  if (eq_mode == EQ_CMA) return cma_step ? cma_step : step_lms[o] + 2;
  return lms_step ? lms_step : step_lms[o];
}

/* Settings sampled at the swap that starts the channel's slot. */
void eqm_slot(int ch, int order, int dfe, int eq_mode, int cma_step, int lms_step) {
  chan_state *st = &chans[ch];
  st->order = order;
  st->dfe = dfe;
  st->eq_mode = eq_mode;
  st->cma_step = cma_step;
  st->lms_step = lms_step;
}

int eqm_sample(int ch, int re, int im, int strobe, int *s_re, int *s_im, int *d_re, int *d_im, int *perr) {
  chan_state *st = &chans[ch];
  int order = st->order, dfe = st->dfe, eq_mode = st->eq_mode, cma_step = st->cma_step, lms_step = st->lms_step;
  int o = order_index(order);
  int feedback = dfe && eq_mode == EQ_LMS;

  memmove(&st->line[1], &st->line[0], sizeof(cpx) * (LINE_LEN - 1));
  st->line[0].re = re;
  st->line[0].im = im;
  if (!strobe) return 0;

  unsigned n = st->count;

  /* filter with three products per tap, each floored by 2^6 */
  int64_t k1 = 0, k2 = 0, k3 = 0;
  for (int k = 0; k < NUM_TAPS; k++) {
    cpx x = regressor(st, k, 0, n, dfe, feedback, 1);
    int64_t wr = asr(st->tap_re[k], 4), wi = asr(st->tap_im[k], 4);
    k1 += asr(wr * (x.re + x.im), 6);
    k2 += asr(x.re * (wi - wr), 6);
    k3 += asr(x.im * (wr + wi), 6);
  }
  int64_t yre = k1 - k3, yim = k1 + k2;

  /* newest decision term */
  if (feedback) {
    unsigned idx = (n - 1) & (DEC_RING - 1);
    int64_t wr = asr(st->tap_re[FB_FIRST], 4), wi = asr(st->tap_im[FB_FIRST], 4);
    yre += (wr * st->dec_re[idx] - wi * st->dec_im[idx]) * 8;
    yim += (wr * st->dec_im[idx] + wi * st->dec_re[idx]) * 8;
  }
  int64_t sre = sat(asr(yre, 8), 16), sim = sat(asr(yim, 8), 16);

  /* delayed tap update with the error of symbol n - 4, if made in the same mode */
  if (eq_mode == EQ_CMA || eq_mode == EQ_LMS) {
    int step = step_of(o, eq_mode, cma_step, lms_step);
    int current = st->err_mode[n & 3] == eq_mode;
    stats[STAT_SKIPPED] += !current;
    stats[STAT_FB_CLEARS] += dfe && eq_mode == EQ_CMA;
    int64_t er = current ? st->err_re[n & 3] : 0, ei = current ? st->err_im[n & 3] : 0;
    for (int k = 0; k < NUM_TAPS; k++) {
      cpx x = regressor(st, k, LMS_DELAY, n, dfe, feedback, 0);
      int64_t m1 = x.re * (er + ei);
      int64_t m2 = er * (x.re + x.im);
      int64_t m3 = ei * (x.re - x.im);
      int64_t dre = m1 - m3, dim = m1 - m2;
      st->tap_re[k] = sat(st->tap_re[k] + asr(dre, step) + (asr(dre, step - 1) & 1), 20);
      st->tap_im[k] = sat(st->tap_im[k] + asr(dim, step) + (asr(dim, step - 1) & 1), 20);
      if (dfe && eq_mode == EQ_CMA && k >= FB_FIRST) st->tap_re[k] = st->tap_im[k] = 0;
    }
  }

  /* decision and errors */
  int dre, dim;
  slice(sre, sim, order, &dre, &dim);
  int64_t dd_re = sat((int64_t)dre * 512 - sre, 16), dd_im = sat((int64_t)dim * 512 - sim, 16);
  int64_t modulus = sre * sre + sim * sim;
  int64_t z = sat(cma_radius[o] - (modulus >> 14), 16);
  int64_t cma_re = sat(asr(sre * z, cma_shift[o]), 16), cma_im = sat(asr(sim * z, cma_shift[o]), 16);

  /* an overload more than two levels outside the constellation makes no
     update and no phase error; constant modulus tests the modulus instead */
  int overload = llabs(dd_re) > 1024 || llabs(dd_im) > 1024;
  int modulus_overload = modulus > ((int64_t)overload_modulus[o] << 18);
  if ((eq_mode == EQ_CMA && modulus_overload) || (eq_mode == EQ_LMS && overload)) {
    stats[STAT_OVERLOADS]++;
    st->err_re[n & 3] = 0;
    st->err_im[n & 3] = 0;
  } else if (eq_mode == EQ_CMA) {
    st->err_re[n & 3] = cma_re;
    st->err_im[n & 3] = cma_im;
  } else if (eq_mode == EQ_LMS) {
    st->err_re[n & 3] = dd_re;
    st->err_im[n & 3] = dd_im;
  } else {
    st->err_re[n & 3] = 0;
    st->err_im[n & 3] = 0;
  }
  st->err_mode[n & 3] = eq_mode;
  int64_t power = (dd_re * dd_re + dd_im * dd_im) >> 4;
  st->avg = st->avg - (st->avg >> AVG_SHIFT) + (power > POWER_MAX ? POWER_MAX : power);
  st->dec_re[n & (DEC_RING - 1)] = dre;
  st->dec_im[n & (DEC_RING - 1)] = dim;
  st->count = (n + 1) & (DEC_RING - 1);

  *s_re = (int)sre;
  *s_im = (int)sim;
  *d_re = dre;
  *d_im = dim;
  /* before LMS the phase error is the fourth-power one, -Im(y^4) / 4, on
     the slicer input rounded to 8 bits; squares and cross product are cut
     to 8 bits again before their product */
  if (eq_mode != EQ_LMS) {
    int shift = nda_shift[o];
    int64_t q_re = sat_nda(asr(sre + (1 << (shift - 1)), shift));
    int64_t q_im = sat_nda(asr(sim + (1 << (shift - 1)), shift));
    int64_t diff = sat_nda(asr(q_re * q_re - q_im * q_im, 6));
    int64_t half = sat_nda(asr(q_re * q_im, 6));
    *perr = modulus_overload ? 0 : (int)(-(diff * half));
  } else {
    *perr = overload ? 0 : (int)sat(asr(sim * dre - sre * dim, 3), 16);
  }
  return 1;
}

int eqm_tap(int ch, int k, int part) { return (int)(part ? chans[ch].tap_im[k] : chans[ch].tap_re[k]); }
int eqm_line(int ch, int i, int part) { return (int)(part ? chans[ch].line[i].im : chans[ch].line[i].re); }
int eqm_dec(int ch, int i, int part) { return part ? chans[ch].dec_im[i] : chans[ch].dec_re[i]; }
int eqm_err(int ch, int i, int part) { return (int)(part ? chans[ch].err_im[i] : chans[ch].err_re[i]); }
int eqm_count(int ch) { return (int)chans[ch].count; }
int eqm_err_mode(int ch, int i) { return chans[ch].err_mode[i]; }
int eqm_avg(int ch) { return (int)chans[ch].avg; }
int eqm_stat(int which) { return (int)stats[which]; }

/* Lock post of the channel as it stands: bit 0 good, bit 1 bad. The figure
   is weighted by order: twice up to 64-QAM, 1.5 times at 128-QAM. */
int eqm_lock(int ch, int order, int enter, int exit_threshold) {
  int64_t power = chans[ch].avg >> AVG_SHIFT, figure;
  int o = order_index(order);
  figure = o <= 2 ? 2 * power : o == 3 ? power + (power >> 1) : power;
  return (figure < enter) | ((figure > exit_threshold) << 1);
}

#ifdef __cplusplus
}
#endif
