#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eq_model.h"
#include "eq_study.h"

long eqm_triggers(int ch);
int eqm_level_avg(int ch);
int eqm_outer_avg(int ch);
int eqm_noise_avg(int ch);
int eqm_spread_avg(int ch);
int eqm_turn_avg(int ch);

/* power of the feed-forward taps, and of all but the largest, in dB of one */
static void tap_power(double *total, double *rest) {
  double sum = 0, peak = 0;
  for (int k = 0; k < 32; k++) {
    double re = eqm_tap(0, k, 0) / 262144.0, im = eqm_tap(0, k, 1) / 262144.0, p = re * re + im * im;
    sum += p;
    if (p > peak) peak = p;
  }
  *total = 10 * log10(sum);
  *rest = 10 * log10(sum - peak + 1e-12);
}

#define SLOT 8 /* symbols of a channel's slot, 16 samples at the AGC */
#define ENTER 12288
#define EXIT 16384
#define NOISELESS 200.0
#define TX_TAPS 81
#define MF_TAPS 41
#define AGC_SLOT 16
#define AGC_SHIFT 6
#define AGC_AVG_WEIGHT 2 /* a of the level average, at most 4 samples per symbol */
#define AGC_RAMP_LIMIT (43541.0 / 1048576.0)
#define AGC_MOVE_LIMIT (87082.0 / 1048576.0)  /* 0.5 dB, a late level move */
#define AGC_FIRST_LIMIT (87082.0 / 1048576.0) /* 0.5 dB, first update after a pooled held jump */
#define AGC_AGE_LIMIT 12                     /* windows of a level change that still jumps */
#define GAIN_LIMIT 8.0
#define WARMUP 24000     /* symbols before the first event */
#define EVENT_SPAN 12000 /* symbols from one event to the next, all counted to the event */
#define CODEWORD 204
#define RS_T 8
#define DEPTH 12
#define BRANCH 17

/* ORDERS */

typedef struct {
  int code, levels;
  double energy, setpoint, ser_es_n0;
  const char *name;
} order_t;

static const order_t orders[] = {
    {0, 3, 10, 2560, 17.6, "16-QAM"},
    {2, 7, 42, 10752, 24.0, "64-QAM"},
    {4, 15, 170, 43520, 30.1, "256-QAM"},
};

static const order_t *order_by_name(int m) {
  for (size_t i = 0; i < sizeof(orders) / sizeof(orders[0]); i++)
    if ((m == 16 && orders[i].code == 0) || (m == 64 && orders[i].code == 2) || (m == 256 && orders[i].code == 4))
      return &orders[i];
  return &orders[2];
}

/* AGC */

/* The gear, level-step and setpoint rules of the AGC note in floating
   point: log2 gains of amplitude, log2 powers for the errors (one unit is
   1,024 of L), slot ends every 16 samples (D = 1). */

enum { AGC_IDLE, AGC_DETECT, AGC_SETTLE, AGC_DROP };

typedef struct {
  double gain, ps, pl, pf, level_avg;
  double rise, fall; /* step sums U and D in setpoint powers */
  int cs, cl, cf, u, state, count, limited, quiet;
  int age;    /* windows with the level average at 0.28 dB or more on one side */
  int pooled; /* the last held jump rested on a whole short window */
  double setpoint, applied; /* S and Sa */
  int jumps, moves;         /* held gear jumps, level changes and late moves, setpoint moves */
  /* study options */
  int change_on_average; /* level change takes E' instead of es */
  int no_ramp_limit;
  int no_late_move; /* the rules before the late move and the pooled first update */
  int no_pooled;    /* the first update after a pooled held jump is not limited */
} agc_t;

static double agc_effective(const agc_t *a) { return a->applied > 0 ? a->applied : a->setpoint; }

static double agc_out_limit(double s) {
  int n = 0;
  while (pow(4, n) < s) n++;
  double v = pow(2, 7 + n);
  return v > 32767 ? 32767 : v;
}

static double agc_low_limit(double s) {
  int p = 0, v = (int)s;
  while (v >> (p + 1)) p++;
  int f = (int)floor(8 * s / pow(2, p)) - 8;
  int j = 8 * (p % 2) + f;
  double root = floor(32 * sqrt((1 + (j % 8 + 0.5) / 8) * pow(2, j / 8)) + 0.5);
  return floor(root * pow(2, p / 2) / 4);
}

static void agc_start(agc_t *a, double input_rms, double setpoint) {
  memset(a, 0, sizeof(*a));
  a->setpoint = setpoint;
  a->applied = setpoint;
  a->gain = log2(sqrt(setpoint * 1024) / input_rms);
  a->u = 100;
  a->quiet = 15;
}

static double agc_target(const agc_t *a) { return log2(agc_effective(a) * 1024) - 2 * a->gain; }

static void agc_set(agc_t *a, double gain) {
  a->gain = gain;
  if (a->gain >= GAIN_LIMIT || a->gain <= -GAIN_LIMIT) {
    a->gain = a->gain > 0 ? GAIN_LIMIT : -GAIN_LIMIT;
    a->state = AGC_IDLE;
  }
}

static void agc_slot_end(agc_t *a) {
  double se = agc_effective(a);
  double ef = a->cf ? agc_target(a) - log2(a->pf / a->cf) : 0;
  if ((a->state == AGC_DETECT && a->cf >= 8) || a->state == AGC_DROP ||
      (a->state == AGC_SETTLE && a->cf >= 16 && fabs(ef) >= 2)) {
    a->u = 0;
    a->ps = a->pl = a->pf = 0;
    a->cs = a->cl = a->cf = 0;
    a->level_avg = 0;
    a->quiet = 0;
    a->limited = 1;
    a->pooled = 0;
    a->applied = se;
    a->state = AGC_SETTLE;
    agc_set(a, a->gain + ef / 2);
    return;
  }
  if (a->state == AGC_DETECT) return;
  int was_settle = a->state == AGC_SETTLE, was_idle = a->state == AGC_IDLE;
  if (a->cs >= 64) {
    double es = agc_target(a) - log2(a->ps / a->cs);
    double pl = a->pl + a->ps;
    int cl = a->cl + a->cs;
    double el = agc_target(a) - log2(pl / cl);
    int window = 64 << (a->u < 6 ? a->u : 6);
    double average = a->state == AGC_IDLE && a->u >= 1 ? a->level_avg + (es - a->level_avg) / (1 << AGC_AVG_WEIGHT) : 0;
    int settle = 0;
    double applied = se;
    /* a level change or reacquire whose average has stood at 0.28 dB or more,
       on one side, for more than AGC_AGE_LIMIT windows is late, and moves by
       0.5 dB at most */
    int age = a->state == AGC_IDLE && a->u >= 1 && fabs(average) >= 0.09375 && (average < 0) == (a->level_avg < 0)
                  ? (a->age < 15 ? a->age + 1 : 15)
                  : 0;
    int late = !a->no_late_move && age > AGC_AGE_LIMIT;
    a->age = age;
    if (fabs(es) >= 2) {
      int held = a->u >= 1 || a->state == AGC_SETTLE;
      agc_set(a, a->gain + es / 2);
      a->u = 0;
      a->pl = 0;
      a->cl = 0;
      a->level_avg = 0;
      a->age = 0;
      a->limited = held;
      a->pooled = 1;
      if (held) {
        a->jumps++;
        if (a->state == AGC_IDLE) {
          a->pf = 0;
          a->cf = 0;
        }
        settle = 1;
      }
    } else if (late && ((cl >= window && a->u >= 6 && fabs(el) >= 0.375) || fabs(average) >= 0.5)) {
      double error = cl >= window && a->u >= 6 && fabs(el) >= 0.375 ? el : es;
      agc_set(a, a->gain + fmax(-AGC_MOVE_LIMIT, fmin(AGC_MOVE_LIMIT, error / 2)));
      a->pl = cl >= window ? 0 : pl;
      a->cl = cl >= window ? 0 : cl;
      a->pf = 0;
      a->cf = 0;
      a->level_avg = 0;
      a->age = 0;
      a->jumps++;
      settle = 1;
    } else if (cl >= window && a->u >= 6 && fabs(el) >= 0.375) {
      agc_set(a, a->gain + el / 2);
      a->u = 0;
      a->pl = a->pf = 0;
      a->cl = a->cf = 0;
      a->level_avg = 0;
      a->limited = 1;
      a->pooled = 1;
      a->jumps++;
      settle = 1;
    } else if (a->state == AGC_IDLE && a->u >= 1 && fabs(average) >= 0.5) {
      agc_set(a, a->gain + (a->change_on_average ? average : es) / 2);
      a->u = 0;
      a->pl = a->pf = 0;
      a->cl = a->cf = 0;
      a->level_avg = 0;
      a->limited = 1;
      a->pooled = 1;
      a->jumps++;
      settle = 1;
    } else if (cl >= window) {
      int k = 0;
      if (a->u >= 1) {
        int v = a->u - 2 > 1 ? a->u - 2 : 1;
        k = (int)floor(log2(v));
        k = k < 1 ? 1 : (k > AGC_SHIFT ? AGC_SHIFT : k);
      }
      double move = el / 2 / (1 << k);
      if (a->limited && a->u >= 1 && !a->no_ramp_limit) move = fmax(-AGC_RAMP_LIMIT, fmin(AGC_RAMP_LIMIT, move));
      else if (a->limited && a->pooled && !a->no_late_move && !a->no_pooled && !a->no_ramp_limit)
        move = fmax(-AGC_FIRST_LIMIT, fmin(AGC_FIRST_LIMIT, move));
      agc_set(a, a->gain + move);
      a->u = a->u < 65535 ? a->u + 1 : 65535;
      a->pl = 0;
      a->cl = 0;
      a->level_avg = average;
    } else {
      a->pl = pl;
      a->cl = cl;
      a->level_avg = average;
      if (a->state == AGC_IDLE && a->quiet == 15 && se != a->setpoint) {
        double step = floor(se / 8) > 1 ? floor(se / 8) : 1;
        applied = a->setpoint > se ? fmin(a->setpoint, se + step) : fmax(a->setpoint, se - step);
        agc_set(a, a->gain + (log2(applied) - log2(se)) / 2);
        a->pf = 0;
        a->cf = 0;
        a->moves++;
        settle = 1;
      }
    }
    a->ps = 0;
    a->cs = 0;
    a->applied = applied;
    if (settle) {
      a->state = AGC_SETTLE;
      a->age = 0;
    }
    else if (was_settle)
      a->state = AGC_IDLE;
    a->quiet = was_idle && a->state == AGC_IDLE ? (a->quiet < 15 ? a->quiet + 1 : 15) : 0;
  }
  if (was_settle && (a->cf >= 16 || a->state == AGC_IDLE)) {
    a->pf = 0;
    a->cf = 0;
  }
}

/* One input sample: the output rails and the token's hold flag */
static int agc_sample(agc_t *a, double in_re, double in_im, double *out_re, double *out_im) {
  double g = pow(2, a->gain), power = in_re * in_re + in_im * in_im;
  double y_re = fmax(-32768, fmin(32767, round(in_re * g)));
  double y_im = fmax(-32768, fmin(32767, round(in_im * g)));
  double se = agc_effective(a), out_limit = agc_out_limit(se), low_limit = agc_low_limit(se);
  int outside = fabs(y_re) >= out_limit || fabs(y_im) >= out_limit;
  int low = fabs(y_re) < low_limit && fabs(y_im) < low_limit;
  int before = a->state;
  int armed = a->state == AGC_IDLE && a->u >= 1, run_armed = armed && a->gain < GAIN_LIMIT;
  /* step sums at two samples per symbol: drifts 2 and 5/16, limits 12 and 10 */
  double level = (y_re * y_re + y_im * y_im) / (se * 1024);
  double rise = a->rise + level - 2, fall = a->fall + 5.0 / 16 - level;
  int rise_detect = armed && rise >= 12, fall_detect = run_armed && fall >= 10;
  a->rise = 0;
  a->fall = 0;
  if (a->state == AGC_IDLE) {
    if ((armed && outside) || rise_detect || fall_detect) {
      a->state = AGC_DETECT;
      if (fall_detect && low) {
        a->pf += power;
        a->cf++;
      } else {
        a->pf = power;
        a->cf = 1;
      }
    } else {
      a->rise = armed ? fmax(rise, 0) : 0;
      a->fall = run_armed ? fmax(fall, 0) : 0;
      if (run_armed && low) {
        a->pf += power;
        a->cf++;
        if (a->cf == 16) a->state = AGC_DROP;
      } else {
        a->pf = 0;
        a->cf = 0;
      }
    }
  } else if (a->state == AGC_DROP && !low) {
    a->pf = 0;
    a->cf = 0;
    a->state = AGC_IDLE;
  } else {
    a->pf += power;
    a->cf++;
  }
  a->ps += power;
  a->cs++;
  int flag = before != AGC_IDLE || a->state == AGC_DETECT || a->state == AGC_DROP;
  if (++a->count == AGC_SLOT) {
    a->count = 0;
    agc_slot_end(a);
  }
  *out_re = y_re;
  *out_im = y_im;
  return flag;
}

/* ONE CHANNEL */

enum { RING = 4096 };

/* Echoes of the top-level profiles in T/2 samples from the main path,
   which runs ECHO_LEAD samples late so that a pre-echo sees the future */
#define PROFILES 4
#define ECHO_LEAD 4
#define ECHO_LINE 24

typedef struct {
  const char *name;
  int count;
  int delay[4];
  double re[4], im[4];
} profile_t;

static const profile_t profiles[PROFILES] = {
    {"none", 0, {0}, {0}, {0}},
    {"in-span", 3, {-4, 4, 9}, {0.07, -0.12, 0.04}, {-0.07, 0.12, 0.04}},
    {"long", 4, {-4, 4, 9, 14}, {0.07, -0.12, 0.04, 0.0}, {-0.07, 0.12, 0.04, -0.178}},
    {"far", 4, {-4, 4, 9, 19}, {0.07, -0.12, 0.04, -0.0398}, {-0.07, 0.12, 0.04, 0.0398}},
};

typedef struct {
  const order_t *order;
  agc_t agc;
  double tx[TX_TAPS], mf[MF_TAPS];
  double tx_re[TX_TAPS], tx_im[TX_TAPS], mf_re[MF_TAPS], mf_im[MF_TAPS];
  double level, amplitude, noise;
  int sent_re[RING], sent_im[RING];
  int dec_re[RING], dec_im[RING], z_re[RING], z_im[RING];
  int lms, good_run, bad_run, falls, m;
  int entry; /* symbol of the first entry to EQ_LMS */
  int lag, rotation, last_match;
  long slips;
  int profile, dfe;
  double shaped_re[ECHO_LINE], shaped_im[ECHO_LINE];
  double carrier_phase, carrier_freq, derotator; /* cycles, and cycles a T/2 sample */
  double carrier_rate;                           /* change of carrier_freq a symbol */
  int forced_flag;                               /* samples left of a flag set by the study */
} channel_t;

/* latest first entry to EQ_LMS over the runs of a study line */
static int latest_entry;

static void print_entry(void) {
  printf("  first entry to EQ_LMS at most %d symbols after the start\n", latest_entry);
  latest_entry = 0;
}

static void channel_start(channel_t *c, const order_t *o, double es_n0, uint64_t seed) {
  memset(c, 0, sizeof(*c));
  c->order = o;
  srrc(c->tx, TX_TAPS, 0.15);
  srrc(c->mf, MF_TAPS, 0.15);
  double peak = 0;
  for (int k = 0; k < MF_TAPS; k++) peak += c->tx[k + (TX_TAPS - MF_TAPS) / 2] * c->mf[MF_TAPS - 1 - k];
  for (int k = 0; k < MF_TAPS; k++) c->mf[k] /= peak * sqrt(2);
  c->level = 1500;
  c->amplitude = sqrt(2 / o->energy);
  c->noise = es_n0 >= NOISELESS ? 0 : sqrt(o->energy * c->amplitude * c->amplitude / (2 * pow(10, es_n0 / 10)));
  agc_start(&c->agc, c->level, o->setpoint);
  seed_random(seed, 12345, 8);
  eqm_reset(0);
  c->lag = -1;
}

/* One symbol: two samples through the AGC, the matched filter and the
   model. Returns the symbol's index. */
static int channel_symbol(channel_t *c, int *held) {
  int m = c->m++;
  c->sent_re[m % RING] = draw_level(c->order->levels);
  c->sent_im[m % RING] = draw_level(c->order->levels);
  if (m % SLOT == 0) {
    if (m > 0) {
      int post = eqm_lock(0, ENTER, EXIT);
      c->good_run = post & 1 ? c->good_run + 1 : (post & 2 ? 0 : c->good_run);
      c->bad_run = post & 2 ? c->bad_run + 1 : (post & 1 ? 0 : c->bad_run);
      if (!c->lms && c->good_run >= 8) {
        c->lms = 1;
        if (!c->entry) {
          c->entry = m;
          if (m > latest_entry) latest_entry = m;
        }
      }
      if (c->lms && c->bad_run >= 4) {
        c->lms = 0;
        c->falls++;
      }
    }
    /* carrier_track is set throughout, as from PHASE on, since the narrow
       gear waits for the band-edge loop to open. The offload posts alone
       then move the derotator. */
    eqm_slot(0, c->order->code, c->dfe, c->lms ? EQM_LMS : EQM_CMA, 0, 0, 1, 1, EQM_GAIN(6, 7, 7, 13),
             EQM_GAIN(8, 10, 12, 19), EQM_GAIN(13, 13, 11, 20), 10);
  }
  *held = 0;
  c->carrier_freq += c->carrier_rate;
  for (int half = 0; half < 2; half++) {
    memmove(&c->tx_re[1], &c->tx_re[0], sizeof(double) * (TX_TAPS - 1));
    memmove(&c->tx_im[1], &c->tx_im[0], sizeof(double) * (TX_TAPS - 1));
    c->tx_re[0] = half == 0 ? c->sent_re[m % RING] : 0;
    c->tx_im[0] = half == 0 ? c->sent_im[m % RING] : 0;
    double s_re = 0, s_im = 0;
    for (int k = 0; k < TX_TAPS; k++) {
      s_re += c->tx[k] * c->tx_re[k];
      s_im += c->tx[k] * c->tx_im[k];
    }
    if (c->profile) {
      const profile_t *p = &profiles[c->profile];
      memmove(&c->shaped_re[1], &c->shaped_re[0], sizeof(double) * (ECHO_LINE - 1));
      memmove(&c->shaped_im[1], &c->shaped_im[0], sizeof(double) * (ECHO_LINE - 1));
      c->shaped_re[0] = s_re;
      c->shaped_im[0] = s_im;
      s_re = c->shaped_re[ECHO_LEAD];
      s_im = c->shaped_im[ECHO_LEAD];
      for (int e = 0; e < p->count; e++) {
        int k = ECHO_LEAD + p->delay[e];
        s_re += p->re[e] * c->shaped_re[k] - p->im[e] * c->shaped_im[k];
        s_im += p->re[e] * c->shaped_im[k] + p->im[e] * c->shaped_re[k];
      }
    }
    /* carrier less the derotator */
    double turn_re = cos(2 * M_PI * c->carrier_phase), turn_im = sin(2 * M_PI * c->carrier_phase);
    double turned = s_re * turn_re - s_im * turn_im;
    s_im = s_re * turn_im + s_im * turn_re;
    s_re = turned;
    c->carrier_phase += c->carrier_freq - c->derotator;
    c->carrier_phase -= floor(c->carrier_phase);
    s_re = (s_re * c->amplitude + c->noise * gaussian()) * c->level;
    s_im = (s_im * c->amplitude + c->noise * gaussian()) * c->level;
    double a_re, a_im;
    int flag = agc_sample(&c->agc, s_re, s_im, &a_re, &a_im);
    if (c->forced_flag > 0) {
      flag = 1;
      c->forced_flag--;
    }
    memmove(&c->mf_re[1], &c->mf_re[0], sizeof(double) * (MF_TAPS - 1));
    memmove(&c->mf_im[1], &c->mf_im[0], sizeof(double) * (MF_TAPS - 1));
    c->mf_re[0] = a_re;
    c->mf_im[0] = a_im;
    double m_re = 0, m_im = 0;
    for (int k = 0; k < MF_TAPS; k++) {
      m_re += c->mf[k] * c->mf_re[k];
      m_im += c->mf[k] * c->mf_im[k];
    }
    int z_re, z_im, d_re, d_im, hold, post_valid, post;
    if (eqm_sample(0, 1, clamp16(lround(m_re)), clamp16(lround(m_im)), half == 0, flag, EQM_NO_RESTART, &z_re, &z_im,
                   &d_re, &d_im, &hold, &post_valid, &post)) {
      c->dec_re[m % RING] = d_re;
      c->dec_im[m % RING] = d_im;
      c->z_re[m % RING] = z_re;
      c->z_im[m % RING] = z_im;
      *held = hold;
    }
    /* the offload moves the derotator at once */
    if (post_valid) c->derotator += post / 4294967296.0;
  }
  return m;
}

static void turn(int *x, int *y, int q) {
  for (int i = 0; i < q; i++) {
    int w = *x;
    *x = -*y;
    *y = w;
  }
}

/* Delay and quarter turn of the decisions against the sent symbols */
static void find_lag(channel_t *c) {
  int best = 1 << 30, m = c->m - 1;
  for (int l = 0; l < 200; l++)
    for (int q = 0; q < 4; q++) {
      int errors = 0;
      for (int j = 0; j < 256; j++) {
        int x = c->sent_re[(m - l - j) % RING], y = c->sent_im[(m - l - j) % RING];
        turn(&x, &y, q);
        errors += x != c->dec_re[(m - j) % RING] || y != c->dec_im[(m - j) % RING];
      }
      if (errors < best) {
        best = errors;
        c->lag = l;
        c->rotation = q;
      }
    }
}

/* Whether the decision of symbol m is wrong, once the lag is known. A
   quarter-turn slip costs one symbol after the differential decoding. The
   error vector against the sent point goes to err, in level units
   squared. */
static int judge(channel_t *c, int m, double *err, double *power) {
  int k = (m - c->lag) % RING, match = -1;
  int x = c->sent_re[k], y = c->sent_im[k];
  for (int q = 0; q < 4; q++) {
    if (x == c->dec_re[m % RING] && y == c->dec_im[m % RING]) match = (q + 4 - c->rotation) % 4;
    turn(&x, &y, 1);
  }
  if (match > 0 && match == c->last_match) {
    c->slips++;
    c->rotation = (c->rotation + match) % 4;
  }
  c->last_match = match;
  x = c->sent_re[k];
  y = c->sent_im[k];
  turn(&x, &y, c->rotation);
  double er = c->z_re[m % RING] / 512.0 - x, ei = c->z_im[m % RING] / 512.0 - y;
  *err = er * er + ei * ei;
  *power = x * x + y * y;
  return match != 0;
}

/* Uncorrectable codewords after the convolutional deinterleaver, one byte
   a symbol: byte m of branch m mod 12 leaves the deinterleaver after
   (11 - branch) x 17 x 12 bytes more than branch 11. */
typedef struct {
  int *errors;
  long *first; /* symbol of the word's first error */
  int words;
} rs_t;

static void rs_start(rs_t *r, int symbols) {
  r->words = symbols / CODEWORD + DEPTH + 2;
  r->errors = calloc(r->words, sizeof(int));
  r->first = calloc(r->words, sizeof(long));
}
static void rs_free(rs_t *r) {
  free(r->errors);
  free(r->first);
}
static void rs_error(rs_t *r, long m) {
  long out = m + (long)(DEPTH - 1 - m % DEPTH) * BRANCH * DEPTH;
  if (r->errors[out / CODEWORD]++ == 0) r->first[out / CODEWORD] = m;
}
/* Uncorrectable words whose first wrong symbol left the channel in
   [from, to). A word spans 12 x 204 symbols, so counting it by its centre
   would give the next event's burst to this one. */
static int rs_count(const rs_t *r, long from, long to) {
  int lost = 0;
  for (int w = 0; w < r->words; w++)
    if (r->errors[w] > RS_T && r->first[w] >= from && r->first[w] < to) lost++;
  return lost;
}

/* EVENTS */

typedef struct {
  int events, packets, worst_packets, over, falls, errors, triggers, agc_jumps, agc_moves;
  int fall_count, fall_min, fall_max; /* symbols from the event to its first EQ_DD fall */
} tally_t;

static void tally_add(tally_t *t, const tally_t *e) {
  t->events += e->events;
  t->packets += e->packets;
  t->worst_packets = e->worst_packets > t->worst_packets ? e->worst_packets : t->worst_packets;
  t->over += e->over;
  t->falls += e->falls;
  t->errors += e->errors;
  t->triggers += e->triggers;
  t->agc_jumps += e->agc_jumps;
  t->agc_moves += e->agc_moves;
  if (e->fall_count) {
    t->fall_min = t->fall_count == 0 || e->fall_min < t->fall_min ? e->fall_min : t->fall_min;
    t->fall_max = e->fall_max > t->fall_max ? e->fall_max : t->fall_max;
    t->fall_count += e->fall_count;
  }
}

typedef struct {
  int change_on_average, no_ramp_limit, no_late_move, no_pooled;
} options_t;

static options_t options;

/* A study trace: the symbols of one event on one seed, and a line per event */
static int trace_seed = -1, trace_event = -1, trace_span = 400, trace_events, current_seed;

/* Events on one seed, EVENT_SPAN symbols apart, each tallied on its own:
   level steps of the given dB (alternately down and up) or setpoint
   writes (dB from the built-in value). Returns 0 if the channel was not
   in LMS before the first event. */
static int event_run(const order_t *o, double es_n0, const double *events, int count, int writes, uint64_t seed,
                     tally_t *per) {
  static channel_t c;
  channel_start(&c, o, es_n0, seed);
  c.agc.change_on_average = options.change_on_average;
  c.agc.no_ramp_limit = options.no_ramp_limit;
  c.agc.no_late_move = options.no_late_move;
  c.agc.no_pooled = options.no_pooled;
  int total = WARMUP + count * EVENT_SPAN;
  rs_t rs;
  rs_start(&rs, total + 8 * CODEWORD * DEPTH);
  memset(per, 0, sizeof(tally_t) * count);
  int event = -1, falls_before = 0, jumps_before = 0, moves_before = 0;
  long triggers_before = 0;
  int offset = (int)(uniform() * 2 * SLOT);
  for (int n = 0; n < total + 4000; n++) {
    int at = n - WARMUP - offset;
    if (at >= 0 && at % EVENT_SPAN == 0 && at / EVENT_SPAN < count) {
      if (event >= 0) {
        per[event].falls = c.falls - falls_before;
        per[event].triggers = (int)(eqm_triggers(0) - triggers_before);
        per[event].agc_jumps = c.agc.jumps - jumps_before;
        per[event].agc_moves = c.agc.moves - moves_before;
      }
      event = at / EVENT_SPAN;
      double db = events[event];
      if (writes)
        c.agc.setpoint = floor(o->setpoint * pow(10, db / 10) + 0.5);
      else
        c.level *= pow(10, (event % 2 ? db : -db) / 20);
      falls_before = c.falls;
      triggers_before = eqm_triggers(0);
      jumps_before = c.agc.jumps;
      moves_before = c.agc.moves;
      per[event].events = 1;
    }
    if (event >= 0 && at == (event + 1) * EVENT_SPAN) {
      per[event].falls = c.falls - falls_before;
      per[event].triggers = (int)(eqm_triggers(0) - triggers_before);
      per[event].agc_jumps = c.agc.jumps - jumps_before;
      per[event].agc_moves = c.agc.moves - moves_before;
      event = -2;
    }
    int held;
    int m = channel_symbol(&c, &held);
    if (c.lag < 0 && m == WARMUP - 2000) {
      if (!c.lms) {
        rs_free(&rs);
        return 0;
      }
      find_lag(&c);
    }
    if (c.lag < 0 || m < c.lag + 16) continue;
    double err, power;
    int wrong = judge(&c, m, &err, &power);
    if (wrong) rs_error(&rs, m);
    int since = n - WARMUP - offset - trace_event * EVENT_SPAN;
    if (current_seed == trace_seed && trace_event >= 0 && since >= -4 && since < trace_span) {
      double taps_total, taps_rest;
      tap_power(&taps_total, &taps_rest);
      printf("%5d R %6d D %5d N %5d W %6d taps %+6.2f %6.1f f %8d g%d z %6.2f %6.2f d %3d %3d %s h%3d a %+6.3f dB "
             "agc %6.3f V %6d F %6d %s %s %c\n",
             since, eqm_turn_avg(0), eqm_spread_avg(0) >> 7, eqm_noise_avg(0) >> 10, eqm_outer_avg(0),
             taps_total, taps_rest, eqm_loop(0, 1), eqm_loop(0, 2), c.z_re[m % RING] / 512.0,
             c.z_im[m % RING] / 512.0, c.dec_re[m % RING], c.dec_im[m % RING], held ? "H" : ".", eqm_loop(0, 4),
             20 * log10(eqm_gain(0, m & 3) / 262144.0), 6.0206 * c.agc.gain, eqm_level_avg(0), eqm_avg(0) >> 8,
             c.agc.state == AGC_SETTLE ? "S" : c.agc.state == AGC_IDLE ? "i" : "d", c.lms ? "L" : "C",
             wrong ? 'X' : ' ');
    }
    if (event >= 0) {
      per[event].errors += wrong;
      if (c.falls > falls_before && per[event].fall_count == 0) {
        per[event].fall_count = 1;
        per[event].fall_min = per[event].fall_max = at - event * EVENT_SPAN;
      }
    }
  }
  for (int e = 0; e < count; e++) {
    long from = WARMUP + offset + (long)e * EVENT_SPAN;
    int lost = rs_count(&rs, from, from + EVENT_SPAN);
    per[e].packets = lost;
    per[e].worst_packets = lost;
    per[e].over = lost > 4;
    if (trace_events && (lost || per[e].falls))
      printf("    seed %d event %d: %d packets, %d errors, %d falls, %d triggers\n", current_seed, e, lost, per[e].errors,
             per[e].falls, per[e].triggers);
  }
  rs_free(&rs);
  return 1;
}

static void print_header(void) {
  printf("  %-16s %4s %8s %6s %6s %6s %9s %9s %9s %6s  %s\n", "case", "n", "packets", "worst", "over 4", "falls",
         "errors", "triggers", "AGC jumps", "moves", "first fall after");
}

static void print_tally(const char *label, const tally_t *t) {
  printf("  %-16s %4d %8d %6d %6d %6d %9d %9d %9d %6d", label, t->events, t->packets, t->worst_packets, t->over,
         t->falls, t->errors, t->triggers, t->agc_jumps, t->agc_moves);
  if (t->fall_count) printf("  %d to %d (%d)", t->fall_min, t->fall_max, t->fall_count);
  printf("\n");
}

static const double all_sizes[] = {1, 1.5, 2, 3, 6, 10, 15, 20};

/* seed offset of a step size, its place in the full list */
static int size_index(double db) {
  for (int i = 0; i < 8; i++)
    if (fabs(all_sizes[i] - db) < 1e-9) return i;
  return 8 + (int)(db * 10);
}

static void study_steps(int seeds, const order_t *o, double es_n0, const double *sizes, int count) {
  printf("level steps on %s, %s, %d seeds, 4 steps a run (down, up, down, up) %d symbols apart\n", o->name,
         es_n0 >= NOISELESS ? "noiseless" : "noisy", seeds, EVENT_SPAN);
  print_header();
  for (int s = 0; s < count; s++) {
    double events[4] = {sizes[s], sizes[s], sizes[s], sizes[s]};
    tally_t down = {0}, up = {0}, per[4];
    int skipped = 0;
    for (int seed = 1; seed <= seeds; seed++) {
      current_seed = seed;
      if (!event_run(o, es_n0, events, 4, 0, (uint64_t)seed * 7919 + size_index(sizes[s]), per)) {
        skipped++;
        continue;
      }
      for (int e = 0; e < 4; e++) tally_add(e % 2 ? &up : &down, &per[e]);
    }
    char label[40];
    snprintf(label, sizeof(label), "%.1f dB down", sizes[s]);
    print_tally(label, &down);
    snprintf(label, sizeof(label), "%.1f dB up", sizes[s]);
    print_tally(label, &up);
    if (skipped) printf("  %d runs not in LMS before the first step\n", skipped);
    print_entry();
    fflush(stdout);
  }
}

static void study_writes(int seeds, const order_t *o) {
  static const double writes[] = {0, 1.77, 0, -3, 0, -4.5, 0, -6, 0};
  enum { WRITES = sizeof(writes) / sizeof(writes[0]) };
  printf("setpoint writes on %s, noiseless, %d seeds, one run a seed, writes to 0, +1.77, 0, -3, 0, -4.5, 0, -6\n"
         "and 0 dB of the built-in setpoint, %d symbols apart\n", o->name, seeds, EVENT_SPAN);
  print_header();
  tally_t t[WRITES], per[WRITES];
  memset(t, 0, sizeof(t));
  int skipped = 0;
  for (int seed = 1; seed <= seeds; seed++) {
    current_seed = seed;
    if (!event_run(o, NOISELESS, writes, WRITES, 1, (uint64_t)seed * 104729, per)) {
      skipped++;
      continue;
    }
    for (int w = 0; w < WRITES; w++) tally_add(&t[w], &per[w]);
  }
  for (int w = 0; w < WRITES; w++) {
    char label[40];
    snprintf(label, sizeof(label), "%d: to %+.2f dB", w, writes[w]);
    print_tally(label, &t[w]);
  }
  if (skipped) printf("  %d runs not in LMS before the first write\n", skipped);
  print_entry();
  fflush(stdout);
}

/* STEADY CHANNEL */

static void study_steady(int seeds, long symbols) {
  printf("steady channel, %d seeds of %ld symbols a case after %d symbols of acquisition\n", seeds, symbols, WARMUP);
  printf("  %-8s %-9s %10s %9s %9s %9s %8s %10s %7s\n", "order", "Es/N0", "symbols", "triggers", "per 1e6", "SER",
         "MER dB", "EQ_DD falls", "max W");
  for (size_t i = 0; i < sizeof(orders) / sizeof(orders[0]); i++)
    for (int noisy = 0; noisy < 2; noisy++) {
      const order_t *o = &orders[i];
      double es_n0 = noisy ? o->ser_es_n0 : NOISELESS;
      long count = 0, wrong = 0, triggers = 0, falls = 0, skipped = 0, outer_max = 0;
      double err_sum = 0, power_sum = 0;
      for (int seed = 1; seed <= seeds; seed++) {
        static channel_t c;
        channel_start(&c, o, es_n0, (uint64_t)seed * 15485863 + i * 2 + noisy);
        long triggers_before = 0;
        int falls_before = 0;
        for (long n = 0; n < WARMUP + symbols; n++) {
          int held;
          int m = channel_symbol(&c, &held);
          if (m == WARMUP - 2000) {
            if (!c.lms) break;
            find_lag(&c);
          }
          if (m == WARMUP) {
            triggers_before = eqm_triggers(0);
            falls_before = c.falls;
          }
          if (m < WARMUP) continue;
          if (eqm_outer_avg(0) > outer_max) outer_max = eqm_outer_avg(0);
          double err, power;
          wrong += judge(&c, m, &err, &power);
          err_sum += err;
          power_sum += power;
          count++;
        }
        if (c.lag < 0) {
          skipped++;
          continue;
        }
        triggers += eqm_triggers(0) - triggers_before;
        falls += c.falls - falls_before;
      }
      char level[16];
      snprintf(level, sizeof(level), noisy ? "%.1f dB" : "clean", es_n0);
      printf("  %-8s %-9s %10ld %9ld %9.2f %9.2e %8.2f %10ld %7ld\n", o->name, level, count, triggers,
             count ? triggers * 1e6 / count : 0, count ? (double)wrong / count : 0,
             10 * log10(power_sum / err_sum), falls, outer_max);
      if (skipped) printf("  %ld runs not in LMS\n", skipped);
      print_entry();
      fflush(stdout);
    }
}

/* NOISE BURSTS */

#define BURST_SYMBOLS 1000
#define BURST_RETURN 12000 /* symbols after the burst within which EQ_DD must be back */
#define BURST_PERIOD 16000
#define BURSTS 2           /* a run */

typedef struct {
  int bursts, runs_skipped;
  int onset, during, after;     /* triggers: first 64 symbols, the rest of the burst, after it */
  int with_trigger;             /* bursts with any trigger during the burst */
  int fell, returned, late;     /* EQ_DD fell, back at the end of the return span, not back */
  long return_sum;              /* symbols from the end of the burst to the last rise */
  int return_max;
  double gain_db_max;           /* largest |slicer gain| at the end of the burst */
} burst_tally_t;

/* One run: the channel locks, then BURSTS bursts of the given Es/N0 on a
   noiseless channel, BURST_PERIOD symbols apart */
static void burst_run(const order_t *o, int profile, int dfe, double burst_es_n0, uint64_t seed, burst_tally_t *t) {
  static channel_t c;
  channel_start(&c, o, NOISELESS, seed);
  c.profile = profile;
  c.dfe = dfe;
  double burst_noise = sqrt(o->energy * c.amplitude * c.amplitude / (2 * pow(10, burst_es_n0 / 10)));
  int offset = (int)(uniform() * 2 * SLOT);
  long triggers_before = 0, burst_triggers = 0;
  int falls_before = 0, last_rise = -1, was_lms = 0;
  for (long n = 0; n < WARMUP + (long)BURSTS * BURST_PERIOD; n++) {
    long at = n - WARMUP - offset;
    long phase = at >= 0 ? at % BURST_PERIOD : -1;
    if (n == WARMUP - 2000 && !c.lms) {
      t->runs_skipped++;
      return;
    }
    if (phase == 0) {
      triggers_before = eqm_triggers(0);
      burst_triggers = triggers_before;
      falls_before = c.falls;
      last_rise = -1;
      t->bursts++;
      c.noise = burst_noise;
    }
    if (phase == 64) {
      t->onset += (int)(eqm_triggers(0) - triggers_before);
      triggers_before = eqm_triggers(0);
    }
    if (phase == BURST_SYMBOLS) {
      c.noise = 0;
      int during = (int)(eqm_triggers(0) - triggers_before);
      t->during += during;
      t->with_trigger += eqm_triggers(0) != burst_triggers;
      triggers_before = eqm_triggers(0);
      double a = fabs(20 * log10(eqm_gain(0, 0) / 262144.0));
      if (a > t->gain_db_max) t->gain_db_max = a;
    }
    if (phase == BURST_SYMBOLS + BURST_RETURN) {
      t->after += (int)(eqm_triggers(0) - triggers_before);
      if (c.falls > falls_before) t->fell++;
      if (c.lms) {
        t->returned++;
        int back = last_rise > BURST_SYMBOLS ? last_rise - BURST_SYMBOLS : 0;
        t->return_sum += back;
        if (back > t->return_max) t->return_max = back;
      } else {
        t->late++;
      }
    }
    int held;
    channel_symbol(&c, &held);
    if (current_seed == trace_seed && phase >= 0 && phase < trace_span && at < BURST_PERIOD)
      printf("%5ld %s V %6d W %6d N %6d F %6d triggers %ld a %+6.3f dB %s\n", phase, held ? "H" : ".", eqm_level_avg(0),
             eqm_outer_avg(0), eqm_noise_avg(0) >> 10, eqm_avg(0) >> 8, eqm_triggers(0),
             20 * log10(eqm_gain(0, (c.m - 1) & 3) / 262144.0), c.lms ? "L" : "C");
    if (c.lms && !was_lms && phase >= 0) last_rise = (int)phase;
    was_lms = c.lms;
  }
}

static void study_bursts(int seeds, int order_m, const char *profile_list) {
  const order_t *o = order_by_name(order_m);
  static const double levels[] = {12, 18, 24};
  printf("noise bursts on %s, noiseless between, %d seeds, %d bursts a run of %d symbols, %d symbols apart;\n"
         "EQ_DD must be back %d symbols after the burst\n", o->name, seeds, BURSTS, BURST_SYMBOLS, BURST_PERIOD,
         BURST_RETURN);
  printf("  %-18s %6s %4s %7s %7s %7s %7s %5s %8s %5s %10s %10s %7s\n", "profile", "Es/N0", "n", "onset", "during",
         "with", "after", "falls", "returned", "late", "mean back", "worst back", "|a| dB");
  char list[64];
  snprintf(list, sizeof(list), "%s", profile_list);
  for (char *name = strtok(list, ","); name; name = strtok(NULL, ",")) {
    int profile = 0;
    for (int p = 0; p < PROFILES; p++)
      if (!strcmp(name, profiles[p].name)) profile = p;
    int dfe = profile != 0;
    for (int l = 0; l < 3; l++) {
      burst_tally_t t = {0};
      for (int seed = 1; seed <= seeds; seed++) {
        burst_tally_t one = {0};
        current_seed = seed;
        burst_run(o, profile, dfe, levels[l], (uint64_t)seed * 31337 + profile * 16 + l, &one);
        t.bursts += one.bursts;
        t.runs_skipped += one.runs_skipped;
        t.onset += one.onset;
        t.during += one.during;
        t.with_trigger += one.with_trigger;
        t.after += one.after;
        t.fell += one.fell;
        t.returned += one.returned;
        t.late += one.late;
        t.return_sum += one.return_sum;
        if (one.return_max > t.return_max) t.return_max = one.return_max;
        if (one.gain_db_max > t.gain_db_max) t.gain_db_max = one.gain_db_max;
      }
      char label[40];
      snprintf(label, sizeof(label), "%s%s", profiles[profile].name, dfe ? ", feedback" : "");
      printf("  %-18s %4.0f dB %4d %7d %7d %7d %7d %5d %8d %5d %10.0f %10d %7.2f\n", label, levels[l], t.bursts,
             t.onset, t.during, t.with_trigger, t.after, t.fell, t.returned, t.late,
             t.returned ? (double)t.return_sum / t.returned : 0, t.return_max, t.gain_db_max);
      if (t.runs_skipped) printf("  %d runs not in LMS before the first burst\n", t.runs_skipped);
      print_entry();
      fflush(stdout);
    }
  }
}

/* One step on one seed, symbol by symbol */
static void study_trace(double db, int seed, int span) {
  static channel_t c;
  const order_t *o = order_by_name(256);
  channel_start(&c, o, NOISELESS, (uint64_t)seed * 7919);
  c.agc.change_on_average = options.change_on_average;
  c.agc.no_ramp_limit = options.no_ramp_limit;
  c.agc.no_late_move = options.no_late_move;
  c.agc.no_pooled = options.no_pooled;
  double agc_before = 0;
  for (int n = 0; n < WARMUP + span; n++) {
    if (n == WARMUP) {
      c.level *= pow(10, db / 20);
      agc_before = c.agc.gain;
    }
    int held;
    int m = channel_symbol(&c, &held);
    if (m == WARMUP - 2000) find_lag(&c);
    if (m < WARMUP - 4) continue;
    double err, power;
    int wrong = judge(&c, m, &err, &power);
    printf("%5d %s h%3d a %+6.3f dB agc %+6.3f dB V %6d %s %s %c\n", m - WARMUP, held ? "H" : ".", eqm_loop(0, 4),
           20 * log10(eqm_gain(0, m & 3) / 262144.0), 6.0206 * (c.agc.gain - agc_before), eqm_level_avg(0),
           c.agc.state == AGC_SETTLE ? "S" : c.agc.state == AGC_IDLE ? "i" : "d", c.lms ? "L" : "C",
           wrong ? 'X' : ' ');
  }
}

/* Carrier ramps on a locked channel. After WARMUP the carrier frequency
   ramps by rate cycles a T/2 sample per symbol for span symbols, down on odd
   seeds and up on even ones. */
static void study_ramp(int seeds, const order_t *o, double rate, int span) {
  printf("carrier ramp on %s, noiseless, %d seeds, %.3g cycles a T/2 sample per symbol over %d symbols\n", o->name,
         seeds, rate, span);
  int runs_triggered = 0, runs_fell = 0;
  long all_triggers = 0, all_errors = 0, all_packets = 0;
  for (int seed = 1; seed <= seeds; seed++) {
    static channel_t c;
    channel_start(&c, o, NOISELESS, (uint64_t)seed * 4099 + 17);
    int total = WARMUP + span + 2000;
    rs_t rs;
    rs_start(&rs, total + 8 * CODEWORD * DEPTH);
    long triggers_before = 0, errors = 0;
    int falls_before = 0, first_trigger = -1;
    double error_power = 0, power_sum = 0;
    for (int n = 0; n < total; n++) {
      if (n == WARMUP) {
        triggers_before = eqm_triggers(0);
        falls_before = c.falls;
        c.carrier_rate = seed % 2 ? -rate : rate;
      }
      if (n == WARMUP + span) c.carrier_rate = 0;
      int held;
      int m = channel_symbol(&c, &held);
      if (c.lag < 0 && m == WARMUP - 2000) find_lag(&c);
      if (c.lag < 0 || m < c.lag + 16 || n < WARMUP) continue;
      double err, power;
      int wrong = judge(&c, m, &err, &power);
      if (wrong) rs_error(&rs, m);
      errors += wrong;
      if (first_trigger < 0 && eqm_triggers(0) != triggers_before) first_trigger = n - WARMUP;
      /* the decision's turn and amplitude against the slicer input */
      if (seed == trace_seed && n >= WARMUP - 50 && n < WARMUP + trace_span) {
        double zr = c.z_re[m % RING], zi = c.z_im[m % RING];
        double dr = 512.0 * c.dec_re[m % RING], di = 512.0 * c.dec_im[m % RING];
        double pr = zr * dr + zi * di, pi = zi * dr - zr * di;
        printf("%5d d %3d %3d turn %+7.4f amp %+7.4f R %6d V %6d D %6d N %6d F %6d triggers %ld a %+6.3f dB\n",
               n - WARMUP, c.dec_re[m % RING], c.dec_im[m % RING], atan2(pi, pr),
               sqrt((zr * zr + zi * zi) / (dr * dr + di * di)) - 1, eqm_turn_avg(0), eqm_level_avg(0),
               eqm_spread_avg(0) >> 7, eqm_noise_avg(0) >> 10, eqm_avg(0) >> 8, eqm_triggers(0) - triggers_before,
               20 * log10(eqm_gain(0, m & 3) / 262144.0));
      }
      if (n >= WARMUP + 2000 && n < WARMUP + span) {
        error_power += err;
        power_sum += power;
      }
    }
    long triggers = eqm_triggers(0) - triggers_before;
    int falls = c.falls - falls_before, lost = rs_count(&rs, WARMUP, total);
    printf("  seed %2d %s: %3ld triggers, first %5d symbols into the ramp, %d EQ_DD falls, %6ld symbol errors, "
           "%3d packets, MER %.1f dB\n", seed, seed % 2 ? "down" : "up  ", triggers, first_trigger, falls, errors, lost,
           10 * log10(power_sum / error_power));
    runs_triggered += triggers > 0;
    runs_fell += falls > 0;
    all_triggers += triggers;
    all_errors += errors;
    all_packets += lost;
    rs_free(&rs);
    fflush(stdout);
  }
  printf("  %ld triggers in %d of %d runs, EQ_DD fell in %d, %ld symbol errors, %ld packets\n", all_triggers,
         runs_triggered, seeds, runs_fell, all_errors, all_packets);
  print_entry();
}

/* A flagged AGC hold during a carrier ramp: AT symbols into the ramp the
   AGC's gain jumps by +1.06 dB with the flag set for FLAG_SYMBOLS, and 33
   symbols later returns by -1.15 dB, as a false step detection does on the
   ramp of test-tb-drift. A rate of zero gives the same flag without the
   ramp. With a step size, a level step of that size (down on odd seeds,
   up on even ones) takes the flag's place. */
#define FLAG_SYMBOLS 40
#define FLAG_RETURN 33
static void study_ramp_flag(int seeds, const order_t *o, double rate, int at, double step_db) {
  if (step_db > 0)
    printf("level step of %.1f dB %d symbols into a carrier ramp on %s, noiseless, %d seeds, %.3g cycles a T/2 sample per "
           "symbol\n", step_db, at, o->name, seeds, rate);
  else
    printf("flagged hold %d symbols into a carrier ramp on %s, noiseless, %d seeds, %.3g cycles a T/2 sample per symbol\n",
           at, o->name, seeds, rate);
  int runs_fell = 0, runs_lost = 0;
  long all_errors = 0, all_packets = 0;
  for (int seed = 1; seed <= seeds; seed++) {
    static channel_t c;
    channel_start(&c, o, NOISELESS, (uint64_t)seed * 4099 + 17);
    int total = WARMUP + at + 6000;
    rs_t rs;
    rs_start(&rs, total + 8 * CODEWORD * DEPTH);
    long errors = 0;
    int falls_before = 0, first_fall = -1;
    for (int n = 0; n < total; n++) {
      if (n == WARMUP) c.carrier_rate = seed % 2 ? -rate : rate;
      if (n == WARMUP + at) {
        falls_before = c.falls;
        if (step_db > 0) {
          c.level *= pow(10, (seed % 2 ? -step_db : step_db) / 20);
        } else {
          c.agc.gain += 1.06 / 6.0206;
          c.forced_flag = 2 * FLAG_SYMBOLS;
        }
      }
      if (step_db <= 0 && n == WARMUP + at + FLAG_RETURN) c.agc.gain -= 1.15 / 6.0206;
      int held;
      int m = channel_symbol(&c, &held);
      if (c.lag < 0 && m == WARMUP - 2000) find_lag(&c);
      if (c.lag < 0 || m < c.lag + 16 || n < WARMUP + at - 200) continue;
      double err, power;
      int wrong = judge(&c, m, &err, &power);
      if (wrong) rs_error(&rs, m);
      errors += wrong;
      if (first_fall < 0 && c.falls > falls_before) first_fall = n - WARMUP - at;
      if (seed == trace_seed && n >= WARMUP + at - 20 && n < WARMUP + at + trace_span) {
        double zr = c.z_re[m % RING], zi = c.z_im[m % RING];
        double dr = 512.0 * c.dec_re[m % RING], di = 512.0 * c.dec_im[m % RING];
        double pr = zr * dr + zi * di, pi = zi * dr - zr * di;
        printf("%5d %s h%3d d %3d %3d turn %+7.4f amp %+7.4f R %6d f %9d g%d F %6d a %+6.3f dB agc %+6.3f %s %c\n",
               n - WARMUP - at, held ? "H" : ".", eqm_loop(0, 4), c.dec_re[m % RING], c.dec_im[m % RING],
               atan2(pi, pr), sqrt((zr * zr + zi * zi) / (dr * dr + di * di)) - 1, eqm_turn_avg(0), eqm_loop(0, 1),
               eqm_loop(0, 2), eqm_avg(0) >> 8, 20 * log10(eqm_gain(0, m & 3) / 262144.0), 6.0206 * c.agc.gain,
               c.lms ? "L" : "C", wrong ? 'X' : ' ');
      }
    }
    int falls = c.falls - falls_before, lost = rs_count(&rs, WARMUP + at - 200, total);
    printf("  seed %2d %s: %d EQ_DD falls, first %5d symbols after the flag, %6ld symbol errors, %3d packets\n", seed,
           seed % 2 ? "down" : "up  ", falls, first_fall, errors, lost);
    runs_fell += falls > 0;
    runs_lost += lost > 0;
    all_errors += errors;
    all_packets += lost;
    rs_free(&rs);
    fflush(stdout);
  }
  printf("  EQ_DD fell in %d of %d runs, packets lost in %d, %ld symbol errors, %ld packets\n", runs_fell, seeds,
         runs_lost, all_errors, all_packets);
  print_entry();
}

int main(int argc, char **argv) {
  const char *what = argc > 1 ? argv[1] : "";
  int seeds = argc > 2 ? atoi(argv[2]) : 8;
  if (getenv("TRACE_SEED")) trace_seed = atoi(getenv("TRACE_SEED"));
  if (getenv("TRACE_EVENT")) trace_event = atoi(getenv("TRACE_EVENT"));
  if (getenv("TRACE_SPAN")) trace_span = atoi(getenv("TRACE_SPAN"));
  trace_events = getenv("TRACE_EVENTS") != NULL;
  for (int i = 3; i < argc; i++) {
    if (!strcmp(argv[i], "average")) options.change_on_average = 1;
    if (!strcmp(argv[i], "no-ramp-limit")) options.no_ramp_limit = 1;
    if (!strcmp(argv[i], "no-late-move")) options.no_late_move = 1;
    if (!strcmp(argv[i], "no-pooled")) options.no_pooled = 1;
  }
  if (!strcmp(what, "steps")) {
    study_steps(seeds, order_by_name(256), NOISELESS, all_sizes, 8);
  } else if (!strcmp(what, "sizes") && argc > 3) {
    double list[8];
    int count = 0;
    for (char *t = strtok(argv[3], ","); t && count < 8; t = strtok(NULL, ",")) list[count++] = atof(t);
    study_steps(seeds, order_by_name(argc > 4 ? atoi(argv[4]) : 256), NOISELESS, list, count);
  } else if (!strcmp(what, "small")) {
    study_steps(seeds, order_by_name(256), NOISELESS, all_sizes, 4);
  } else if (!strcmp(what, "steps-64")) {
    study_steps(seeds, order_by_name(64), NOISELESS, all_sizes, 8);
  } else if (!strcmp(what, "steps-16")) {
    study_steps(seeds, order_by_name(16), NOISELESS, all_sizes, 8);
  } else if (!strcmp(what, "writes")) {
    study_writes(seeds, order_by_name(256));
  } else if (!strcmp(what, "trace")) {
    study_trace(atof(argv[2]), argc > 3 ? atoi(argv[3]) : 1, argc > 4 ? atoi(argv[4]) : 400);
  } else if (!strcmp(what, "bursts")) {
    study_bursts(seeds, argc > 3 ? atoi(argv[3]) : 256, argc > 4 ? argv[4] : "none,in-span,long,far");
  } else if (!strcmp(what, "ramp")) {
    study_ramp(seeds, order_by_name(argc > 3 ? atoi(argv[3]) : 256), argc > 4 ? atof(argv[4]) : 6.94e-7,
               argc > 5 ? atoi(argv[5]) : 30000);
  } else if (!strcmp(what, "ramp-flag")) {
    study_ramp_flag(seeds, order_by_name(argc > 3 ? atoi(argv[3]) : 256), argc > 4 ? atof(argv[4]) : 6.94e-7,
                    argc > 5 ? atoi(argv[5]) : 7000, argc > 6 ? atof(argv[6]) : 0);
  } else if (!strcmp(what, "steady")) {
    study_steady(seeds, argc > 3 ? atol(argv[3]) : 250000);
  } else {
    fprintf(stderr, "usage: %s steps|small|sizes|steps-64|steps-16|writes|steady|bursts|ramp [seeds] [options]\n", argv[0]);
    return 2;
  }
  return 0;
}
