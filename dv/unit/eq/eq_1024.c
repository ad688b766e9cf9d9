#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eq_model.h"
#include "eq_study.h"

int eqm_stat(int which);
void eqm_give_decision(int re, int im);

#define ORDER 5
#define LEVELS 31
#define ENERGY 682.0 /* mean |a|^2 in level units */
#define SCALE 256.0  /* input LSBs per level */
#define SEEDS 16
#define SLOT 8
#define ENTER 12288
#define EXIT 16384
#define HISTORY 64
#define PROFILES 3
#define NOISELESS 200.0
#define STAT_DD 5 /* phase-loop updates with the decision-directed detector, of the model's counts */
#define LMS_AGE_MAX 1023 /* LMS symbols before the phase loop and the step hand over */

static const char *profile_names[PROFILES] = {"clean", "in-span", "long"};

/* echoes of the top-level profiles */
static const echo_profile_t profiles[PROFILES] = {
    {0, {0}, {0}, {0}},
    {3, {-4, 4, 9}, {0.07, -0.12, 0.04}, {-0.07, 0.12, 0.04}},
    {4, {-4, 4, 9, 14}, {0.07, -0.12, 0.04, 0.0}, {-0.07, 0.12, 0.04, -0.178}},
};

static int compare_double(const void *a, const void *b) {
  double x = *(const double *)a, y = *(const double *)b;
  return x < y ? -1 : x > y;
}

typedef struct {
  double mean, spread, low, high;
} stats_t;

static stats_t summarize(const double *v, int n) {
  stats_t s = {0, 0, 1e300, -1e300};
  for (int i = 0; i < n; i++) {
    s.mean += v[i];
    s.low = v[i] < s.low ? v[i] : s.low;
    s.high = v[i] > s.high ? v[i] : s.high;
  }
  s.mean /= n;
  for (int i = 0; i < n; i++) s.spread += (v[i] - s.mean) * (v[i] - s.mean);
  s.spread = n > 1 ? sqrt(s.spread / (n - 1)) : 0;
  return s;
}

static double median(double *v, int n) {
  qsort(v, n, sizeof(double), compare_double);
  return n % 2 ? v[n / 2] : (v[n / 2 - 1] + v[n / 2]) / 2;
}

/* Recent decisions, newest first, for the delay search */
enum { DECISIONS = 256 };
static int dec_ring[DECISIONS][2], dec_newest;
static void decision_push(int re, int im) {
  dec_newest = (dec_newest + 1) % DECISIONS;
  dec_ring[dec_newest][0] = re;
  dec_ring[dec_newest][1] = im;
}
static int decision_at(int back, int part) { return dec_ring[(dec_newest - back + DECISIONS) % DECISIONS][part]; }

/* SYMBOL SOURCE */

typedef struct {
  const echo_profile_t *profile;
  double sigma;
  symbol_line_t line;
} source_t;

static void source_start(source_t *s, int profile, double es_n0) {
  memset(s, 0, sizeof(*s));
  s->profile = &profiles[profile];
  s->sigma = es_n0 >= NOISELESS ? 0 : SCALE * sqrt(ENERGY / 2 * pow(10, -es_n0 / 10));
  for (int k = 0; k < LINE_HISTORY; k++) {
    s->line.symbol_re[k] = draw_level(LEVELS);
    s->line.symbol_im[k] = draw_level(LEVELS);
  }
}

/* Two T/2 samples of the symbol 8 back, on time and half a symbol later,
   through the echoes and the noise */
static void source_symbol(source_t *s, int in_re[2], int in_im[2]) {
  double symbol_re = draw_level(LEVELS);
  double symbol_im = draw_level(LEVELS);
  line_push(&s->line, symbol_re, symbol_im);
  for (int half = 0; half < 2; half++) {
    double yr, yi;
    line_sample(&s->line, half);
    line_echo(&s->line, s->profile, &yr, &yi);
    in_re[half] = clamp16(lround(SCALE * yr + s->sigma * gaussian()));
    in_im[half] = clamp16(lround(SCALE * yi + s->sigma * gaussian()));
  }
}

/* ONE CHANNEL THROUGH THE MODEL */

typedef struct {
  int dfe, profile, loop, sequencer;
  double residual, es_n0;
  int cma_step, lms_entry, lms_track; /* register fields, zero for the built-in steps */
  int entry_symbols;                  /* LMS symbols at lms_entry before lms_track */
  int wide, narrow, track;            /* packed gains */
  int enter, exit_threshold;
} setup_t;

static setup_t default_setup(void) {
  setup_t u = {0};
  u.loop = 1;
  u.sequencer = 1;
  u.es_n0 = 37;
  u.entry_symbols = LMS_AGE_MAX;
  u.wide = EQM_GAIN(6, 7, 7, 13);
  u.narrow = EQM_GAIN(8, 10, 12, 19);
  u.track = EQM_GAIN(13, 13, 11, 20);
  u.enter = ENTER;
  u.exit_threshold = EXIT;
  return u;
}

typedef struct {
  setup_t setup;
  source_t source;
  int n, lms, lms_symbols, good_run, bad_run, lms_at, fallbacks, forced_mode;
  int z_re, z_im, d_re, d_im, held;
  int given_lag, given_turn; /* sent symbol and quarter turn that replace the decisions in LMS */
} channel_t;

static void channel_start(channel_t *c, const setup_t *u, uint64_t seed) {
  memset(c, 0, sizeof(*c));
  c->setup = *u;
  c->lms_at = -1;
  c->forced_mode = -1;
  c->given_lag = -1;
  seed_random(seed, 12345, 8);
  source_start(&c->source, u->profile, u->es_n0);
  eqm_reset(0);
  eqs_start(0, u->residual / 2);
}

/* One symbol. The sequencer switches on the lock posts at slot starts, or
   forced_mode holds the mode. */
static void channel_symbol(channel_t *c) {
  const setup_t *u = &c->setup;
  if (c->n % SLOT == 0) {
    if (c->n > 0 && u->sequencer) {
      int post = eqm_lock(0, u->enter, u->exit_threshold);
      if (post & 1) {
        c->good_run++;
        c->bad_run = 0;
      } else if (post & 2) {
        c->bad_run++;
        c->good_run = 0;
      }
      if (!c->lms && c->good_run >= 8) {
        c->lms = 1;
        c->lms_symbols = 0;
        if (c->lms_at < 0) c->lms_at = c->n;
      } else if (c->lms && c->bad_run >= 4) {
        c->lms = 0;
        c->fallbacks++;
      }
    }
    if (c->forced_mode >= 0) {
      if (c->forced_mode == EQM_LMS && !c->lms) c->lms_symbols = 0;
      c->lms = c->forced_mode == EQM_LMS;
    }
    int lms_step = c->lms_symbols < u->entry_symbols ? u->lms_entry : u->lms_track;
    eqs_slot(0, 1);
    eqm_slot(0, ORDER, u->dfe, c->lms ? EQM_LMS : EQM_CMA, u->cma_step, lms_step, u->loop, 0, u->wide, u->narrow,
             u->track, 10);
  }
  int in_re[2], in_im[2];
  source_symbol(&c->source, in_re, in_im);
  if (c->given_lag >= 0 && c->lms) {
    int re = (int)c->source.line.symbol_re[c->given_lag], im = (int)c->source.line.symbol_im[c->given_lag];
    for (int turn = 0; turn < c->given_turn; turn++) {
      int w = re;
      re = -im;
      im = w;
    }
    eqm_give_decision(re, im);
  }
  for (int half = 0; half < 2; half++) {
    int rot_re, rot_im, post_valid, post;
    eqs_rotate(0, in_re[half], in_im[half], &rot_re, &rot_im);
    eqm_sample(0, 1, rot_re, rot_im, half == 0, 0, EQM_NO_RESTART, &c->z_re, &c->z_im, &c->d_re, &c->d_im,
               &c->held, &post_valid, &post);
    if (post_valid) eqs_post(0, post);
  }
  c->lms_symbols += c->lms;
  c->n++;
}

static double error_power(const channel_t *c) {
  return (pow(c->d_re * 512.0 - c->z_re, 2) + pow(c->d_im * 512.0 - c->z_im, 2)) / (512.0 * 512.0);
}

static double to_db(double v) { return 10 * log10(v); }

/* phase of the rotator in degrees, unwrapped against the last value */
static double theta_degrees(double last) {
  double turn = (double)(uint32_t)eqm_loop(0, 0) / 4294967296.0 * 360.0;
  while (turn - last > 180) turn -= 360;
  while (turn - last < -180) turn += 360;
  return turn;
}

/* CONSTANT MODULUS */

#define CMA_SYMBOLS 40000
#define CMA_TAIL 10000

/* Decision error figure F (2^-14 level squared) that constant modulus
   reaches with the phase loop, and the symbol at which F first stays below
   twice its final value, for each step shift */
static void study_cma(void) {
  static const int steps[] = {18, 19, 20, 21};
  static const double levels[] = {NOISELESS, 37};
  printf("constant modulus at 1024-QAM, phase loop at the reset gains, residual 0.2%% Rs, %d symbols,\n"
         "%d seeds a case; F over the last %d symbols (2^-14 level squared), narrow gear entry\n",
         CMA_SYMBOLS, SEEDS, CMA_TAIL);
  printf("%-6s %-8s %-6s %22s %18s %16s %14s\n", "shift", "profile", "Es/N0", "F mean (lowest-highest)",
         "F peak of window", "decision MER", "narrow median");
  for (int p = 0; p < 2; p++)
    for (int l = 0; l < 2; l++)
      for (size_t s = 0; s < sizeof(steps) / sizeof(steps[0]); s++) {
        double means[SEEDS], peaks[SEEDS], narrow_at[SEEDS];
        for (int seed = 1; seed <= SEEDS; seed++) {
          setup_t u = default_setup();
          u.profile = p;
          u.es_n0 = levels[l];
          u.residual = 0.002;
          u.sequencer = 0;
          u.cma_step = steps[s];
          channel_t c;
          channel_start(&c, &u, (uint64_t)seed * 1000 + p);
          double sum = 0, peak = 0;
          int count = 0;
          narrow_at[seed - 1] = -1;
          for (int n = 0; n < CMA_SYMBOLS; n++) {
            channel_symbol(&c);
            if (narrow_at[seed - 1] < 0 && eqm_loop(0, 2)) narrow_at[seed - 1] = n;
            if (n >= CMA_SYMBOLS - CMA_TAIL) {
              double f = eqm_avg(0) >> 8;
              sum += f;
              count++;
              peak = f > peak ? f : peak;
            }
          }
          means[seed - 1] = sum / count;
          peaks[seed - 1] = peak;
        }
        stats_t m = summarize(means, SEEDS), k = summarize(peaks, SEEDS);
        double mer = to_db(ENERGY * 16384.0 / m.mean);
        char level[16];
        snprintf(level, sizeof(level), l == 0 ? "clean" : "%.0f dB", levels[l]);
        printf("%-6d %-8s %-6s %8.0f (%6.0f-%6.0f) %18.0f %13.1f dB %14.0f\n", steps[s], profile_names[p], level,
               m.mean, m.low, m.high, k.high, mer, median(narrow_at, SEEDS));
        fflush(stdout);
      }
}

/* Figure of a constellation that turns, phase loop off, for the exit
   threshold */
static void study_rotating(void) {
  static const double rates[] = {3e-4, 1e-3, 1e-2}; /* radians per symbol */
  printf("decision error figure F of a turning constellation, loop off, after %d symbols of constant\n"
         "modulus from a locked start, %d seeds a rate, 37 dB\n", 10000, SEEDS);
  for (size_t r = 0; r < 3; r++) {
    double lows[SEEDS];
    for (int seed = 1; seed <= SEEDS; seed++) {
      setup_t u = default_setup();
      u.loop = 0;
      u.sequencer = 0;
      u.residual = rates[r] / (2 * M_PI);
      channel_t c;
      channel_start(&c, &u, (uint64_t)seed * 77);
      double low = 1e300;
      for (int n = 0; n < 30000; n++) {
        channel_symbol(&c);
        if (n >= 10000) {
          double f = eqm_avg(0) >> 8;
          low = f < low ? f : low;
        }
      }
      lows[seed - 1] = low;
    }
    stats_t s = summarize(lows, SEEDS);
    printf("  %.0e rad per symbol: lowest F %.0f (lowest over seeds), median of the seeds' lowest %.0f\n", rates[r],
           s.low, median(lows, SEEDS));
  }
}

/* LMS STEPS AND MISADJUSTMENT */

#define LMS_CMA 20000
#define LMS_SETTLE 20000
#define LMS_WINDOW 20000
#define REF_SETTLE 20000

/* Misadjustment from two runs of one seed: tracking shift m, then m + 2 on
   the same data. With M(m + 2) = M(m) / 4 the ratio r of the two error
   powers gives M = (r - 1) / (1 - r / 4). The figure at the switch from
   the entry step is F over the 256 symbols before it. */
static void study_lms(void) {
  static const int tracks[] = {16, 17, 18, 19};
  static const int entries[] = {16, 17};
  static const double levels[] = {37, NOISELESS};
  printf("LMS at 1024-QAM after %d symbols of constant modulus, phase loop off, no carrier offset,\n"
         "%d seeds a case; entry shift for %d symbols, then the tracking shift; error power over %d\n"
         "symbols after %d; misadjustment from a second run at the tracking shift + 2 for %d + %d symbols\n"
         "(noisy runs only), as mean +- its standard error\n",
         LMS_CMA, SEEDS, LMS_AGE_MAX, LMS_WINDOW, LMS_SETTLE, REF_SETTLE, LMS_WINDOW);
  printf("%-5s %-5s %-8s %-6s %16s %14s %24s %20s\n", "entry", "track", "profile", "Es/N0", "F at switch",
         "F tracking", "error power (of Es)", "misadjustment");
  for (int p = 0; p < 2; p++)
    for (int l = 0; l < 2; l++)
      for (size_t e = 0; e < 2; e++)
        for (size_t t = 0; t < 4; t++) {
          if (l == 1 && e != 1) continue;
          double at_switch[SEEDS], tracking[SEEDS], power[SEEDS], misadjust[SEEDS];
          for (int seed = 1; seed <= SEEDS; seed++) {
            double measured[2] = {0, 0};
            for (int pass = 0; pass < 2; pass++) {
              setup_t u = default_setup();
              u.profile = p;
              u.es_n0 = levels[l];
              u.loop = 0;
              u.sequencer = 0;
              u.cma_step = 0;
              u.lms_entry = entries[e];
              u.lms_track = tracks[t];
              channel_t c;
              channel_start(&c, &u, (uint64_t)seed * 31 + p);
              c.forced_mode = EQM_CMA;
              int total = LMS_CMA + LMS_SETTLE + LMS_WINDOW + (pass ? REF_SETTLE : 0);
              double sum = 0, f_sum = 0;
              for (int n = 0; n < total; n++) {
                if (n == LMS_CMA) c.forced_mode = EQM_LMS;
                if (pass && n == LMS_CMA + LMS_SETTLE) c.setup.lms_track = tracks[t] + 2;
                channel_symbol(&c);
                if (!pass && c.lms_symbols == LMS_AGE_MAX) at_switch[seed - 1] = eqm_avg(0) >> 8;
                if (n >= total - LMS_WINDOW) {
                  sum += error_power(&c);
                  f_sum += eqm_avg(0) >> 8;
                }
              }
              measured[pass] = sum / LMS_WINDOW;
              if (!pass) tracking[seed - 1] = f_sum / LMS_WINDOW;
            }
            double r = measured[0] / measured[1];
            power[seed - 1] = measured[0] / ENERGY;
            misadjust[seed - 1] = (r - 1) / (1 - r / 4);
          }
          stats_t a = summarize(at_switch, SEEDS), f = summarize(tracking, SEEDS), w = summarize(power, SEEDS),
                  m = summarize(misadjust, SEEDS);
          char level[16];
          snprintf(level, sizeof(level), l == 1 ? "clean" : "%.0f dB", levels[l]);
          char share[32] = "-";
          if (l == 0) snprintf(share, sizeof(share), "%.1f%% +- %.1f%%", 100 * m.mean, 100 * m.spread / sqrt(SEEDS));
          printf("%-5d %-5d %-8s %-6s %7.0f (%6.0f) %14.0f %11.2e (%.1f dB) %16s\n", entries[e], tracks[t],
                 profile_names[p], level, a.mean, a.high, f.mean, w.mean, to_db(1 / w.mean), share);
          fflush(stdout);
        }
}

/* PHASE LOOP */

#define PHASE_SYMBOLS 60000
#define PHASE_WINDOW 20000
#define PHASE_SMOOTH 1025 /* odd, so a steady turn of Theta leaves no offset */

/* Jitter of the rotator phase in decision-directed tracking: the rms of
   Theta about its mean over PHASE_SMOOTH symbols, so that a slow turn
   shared with the taps is not counted */
static void study_phase(void) {
  static const int gains[][4] = {{13, 13, 11, 20}, {13, 14, 11, 22}, {13, 12, 11, 18}, {13, 15, 11, 24}};
  static const char *labels[] = {"reset", "half", "double", "quarter"};
  printf("decision-directed phase jitter at 1024-QAM, 37 dB, clean profile, blind start with the sequencer,\n"
         "residual 0.2%% Rs, no offload, %d seeds a case; rms of Theta about its %d-symbol mean over the last %d\n"
         "of %d symbols, of the runs that reached the decision-directed detector\n",
         SEEDS, PHASE_SMOOTH, PHASE_WINDOW, PHASE_SYMBOLS);
  printf("%-8s %-16s %-8s %-4s %14s %14s %10s %16s\n", "gain", "(kp, ki)", "profile", "mode", "jitter mean",
         "highest", "tracked", "MER mean");
  for (size_t g = 0; g < 4; g++)
    for (int p = 0; p < 1; p++)
      for (int dfe = 0; dfe < 2; dfe++) {
        double jitter[SEEDS], mer[SEEDS];
        int tracked = 0;
        for (int seed = 1; seed <= SEEDS; seed++) {
          setup_t u = default_setup();
          u.profile = p;
          u.dfe = dfe;
          u.residual = 0.002;
          u.track = EQM_GAIN(gains[g][0], gains[g][1], gains[g][2], gains[g][3]);
          channel_t c;
          channel_start(&c, &u, (uint64_t)seed * 13 + p);
          static double theta[PHASE_WINDOW];
          double last = 0, power = 0;
          long dd_from = 0;
          for (int n = 0; n < PHASE_SYMBOLS; n++) {
            if (n == PHASE_SYMBOLS - PHASE_WINDOW) dd_from = eqm_stat(STAT_DD);
            channel_symbol(&c);
            last = theta_degrees(last);
            if (n >= PHASE_SYMBOLS - PHASE_WINDOW) {
              theta[n - (PHASE_SYMBOLS - PHASE_WINDOW)] = last;
              power += error_power(&c);
            }
          }
          double sum = 0;
          int count = 0;
          double window = 0;
          const int half = PHASE_SMOOTH / 2;
          for (int k = 0; k < PHASE_SMOOTH; k++) window += theta[k];
          for (int k = half; k + half + 1 < PHASE_WINDOW; k++) {
            double mean = window / PHASE_SMOOTH;
            sum += (theta[k] - mean) * (theta[k] - mean);
            count++;
            window += theta[k + half + 1] - theta[k - half];
          }
          if (eqm_stat(STAT_DD) - dd_from != PHASE_WINDOW) continue;
          jitter[tracked] = sqrt(sum / count);
          mer[tracked++] = to_db(ENERGY * PHASE_WINDOW / power);
        }
        if (!tracked) {
          printf("%-8s no run reached the decision-directed detector\n", labels[g]);
          continue;
        }
        stats_t j = summarize(jitter, tracked), m = summarize(mer, tracked);
        char gain[32];
        snprintf(gain, sizeof(gain), "%d,%d %d,%d", gains[g][0], gains[g][1], gains[g][2], gains[g][3]);
        printf("%-8s %-16s %-8s %-4s %11.3f deg %10.3f deg %7d/%2d %13.2f dB\n", labels[g], gain, profile_names[p],
               dfe ? "DFE" : "LE", j.mean, j.high, tracked, SEEDS, m.mean);
        fflush(stdout);
      }
}

/* GEARS */

#define GEAR_SYMBOLS 40000
#define GEAR_SETTLE 10000
#define GEAR_EVERY 64

/* Lock figure A of the phase loop before LMS, in units of 2^10: in the wide
   gear while the loop cannot lock (carrier beyond the range of f, so the
   constellation keeps turning at the rest), and in the narrow gear once
   locked */
static void study_gears(void) {
  static const double levels[] = {NOISELESS, 37, 20};
  static const double unlocked[] = {0.07, 0.10, -0.10};
  printf("phase-loop lock figure A / 2^10 at 1024-QAM before LMS, reset gains, %d seeds a case, sampled\n"
         "every %d symbols after %d of %d; spread is one standard deviation of the samples\n",
         SEEDS, GEAR_EVERY, GEAR_SETTLE, GEAR_SYMBOLS);
  printf("%-8s %-8s %-26s %10s %10s %10s %10s %14s\n", "profile", "Es/N0", "case", "mean", "spread", "lowest",
         "highest", "gear changes");
  static double samples[SEEDS * GEAR_SYMBOLS / GEAR_EVERY];
  for (int p = 0; p < 2; p++)
    for (int l = 0; l < 3; l++)
      for (int k = 0; k < 4; k++) {
        int count = 0, changes = 0;
        for (int seed = 1; seed <= SEEDS; seed++) {
          setup_t u = default_setup();
          u.profile = p;
          u.es_n0 = levels[l];
          u.sequencer = 0;
          u.residual = k < 3 ? unlocked[k] : 0.002;
          channel_t c;
          channel_start(&c, &u, (uint64_t)seed * 57 + k);
          int gear = 0, locked = k == 3 ? 0 : -1;
          for (int n = 0; n < GEAR_SYMBOLS; n++) {
            channel_symbol(&c);
            int now = eqm_loop(0, 2);
            if (k == 3 && now && locked < 0) locked = n;
            if (n >= GEAR_SETTLE && now != gear) changes++;
            gear = now;
            int take = k < 3 ? !now : (locked >= 0 && n >= GEAR_SETTLE && now);
            if (n >= GEAR_SETTLE && n % GEAR_EVERY == 0 && take) samples[count++] = eqm_loop(0, 3) / 1024.0;
          }
        }
        char level[16], label[48];
        snprintf(level, sizeof(level), l == 0 ? "clean" : "%.0f dB", levels[l]);
        if (k < 3)
          snprintf(label, sizeof(label), "wide, unlocked, %+.0f%% Rs", 100 * unlocked[k]);
        else
          snprintf(label, sizeof(label), "narrow, locked");
        if (!count) {
          printf("%-8s %-8s %-26s no samples, %d gear changes\n", profile_names[p], level, label, changes);
          continue;
        }
        stats_t s = summarize(samples, count);
        printf("%-8s %-8s %-26s %10.1f %10.1f %10.1f %10.1f %14d\n", profile_names[p], level, label, s.mean, s.spread,
               s.low, s.high, changes);
        fflush(stdout);
      }
}

/* HAND-OVER TRACE */

#define SETTLED 4096 /* F of a channel that LMS has settled, a quarter level squared */

#define TRACE_CMA 12000
#define TRACE_SYMBOLS 40000
#define TRACE_WINDOW 1024
#define TRACE_BLOCK 32
#define TRACE_POINTS 4
#define TRACE_VARIANTS 7

enum { AS_BUILT, NO_OFFSET, PHASE_GIVEN, FROZEN, FROZEN_PHASE_GIVEN, GIVEN_DECISIONS, NARROW_SLOW };

static const char *variant_names[TRACE_VARIANTS] = {"as built",    "no carrier offset",      "phase given",
                                                    "taps frozen", "frozen and phase given", "decisions given",
                                                    "narrow gear j_n = 2"};

/* Windows of TRACE_WINDOW symbols, from the start of LMS: the end of
   constant modulus, the hand-over count, and two later */
static const int trace_from[TRACE_POINTS] = {-TRACE_WINDOW, 1024, 4096, TRACE_SYMBOLS - TRACE_CMA - TRACE_WINDOW};

typedef struct {
  double figure, mer, mer_rest, jitter, wrong, moved, dd;
} trace_t;

/* Sent symbols against the decisions: the lag and quarter turn with the
   most matches over the last TRACE_WINDOW symbols */
static void find_lag(const int (*sent)[2], const int (*decided)[2], int n, int *lag, int *turn) {
  int best = -1;
  for (int l = 0; l < HISTORY; l++)
    for (int q = 0; q < 4; q++) {
      int hits = 0;
      for (int m = n - TRACE_WINDOW; m < n; m++) {
        int x = sent[m - l][0], y = sent[m - l][1];
        for (int t = 0; t < q; t++) {
          int w = x;
          x = -y;
          y = w;
        }
        hits += x == decided[m][0] && y == decided[m][1];
      }
      if (hits > best) {
        best = hits;
        *lag = l;
        *turn = q;
      }
    }
}

/* One window against the sent symbols. Each block of TRACE_BLOCK symbols
   takes its own phase and quarter turn, S = sum z conj(a) in level units;
   the error left after that phase is the rest, and the spread of the
   block phases about their mean the jitter. */
static void trace_window(const int (*sent)[2], const int (*decided)[2], const double (*slicer)[2], int from, int lag,
                         trace_t *t) {
  double total = 0, rest = 0, energy = 0, phases[TRACE_WINDOW / TRACE_BLOCK];
  int wrong = 0, blocks = 0;
  for (int b = from; b + TRACE_BLOCK <= from + TRACE_WINDOW; b += TRACE_BLOCK) {
    double s_re = 0, s_im = 0, z2 = 0, a2 = 0;
    for (int m = b; m < b + TRACE_BLOCK; m++) {
      double ar = sent[m - lag][0], ai = sent[m - lag][1], zr = slicer[m][0] / 512.0, zi = slicer[m][1] / 512.0;
      s_re += zr * ar + zi * ai;
      s_im += zi * ar - zr * ai;
      z2 += zr * zr + zi * zi;
      a2 += ar * ar + ai * ai;
    }
    /* the quarter turn that brings S nearest the real axis */
    int q = 0;
    double best = -1e300;
    for (int k = 0; k < 4; k++) {
      double c = cos(k * M_PI / 2), s = sin(k * M_PI / 2), re = s_re * c + s_im * s;
      if (re > best) {
        best = re;
        q = k;
      }
    }
    double c = cos(q * M_PI / 2), s = sin(q * M_PI / 2);
    double re = s_re * c + s_im * s, im = s_im * c - s_re * s;
    total += z2 - 2 * re + a2;
    rest += z2 - 2 * sqrt(re * re + im * im) + a2;
    energy += a2;
    phases[blocks++] = atan2(im, re);
    for (int m = b; m < b + TRACE_BLOCK; m++) {
      int x = sent[m - lag][0], y = sent[m - lag][1];
      for (int k = 0; k < q; k++) {
        int w = x;
        x = -y;
        y = w;
      }
      wrong += x != decided[m][0] || y != decided[m][1];
    }
  }
  stats_t p = summarize(phases, blocks);
  t->mer = to_db(energy / total);
  t->mer_rest = to_db(energy / rest);
  t->jitter = p.spread * 180 / M_PI;
  t->wrong = 100.0 * wrong / (blocks * TRACE_BLOCK);
}

/* Depth of constant modulus against the sent symbols, by step and
   narrow-gear gain, with the loop as built and with the phase given */
#define DEPTH_SYMBOLS 40000
#define DEPTH_POINTS 4
static void study_depth(void) {
  static const int at[DEPTH_POINTS] = {5000, 10000, 20000, 40000};
  static const int steps[][2] = {{20, 20}, {21, 21}, {22, 22}, {23, 23}, {20, 22}, {20, 23}};
  static int sent[DEPTH_SYMBOLS][2], decided[DEPTH_SYMBOLS][2];
  static double slicer[DEPTH_SYMBOLS][2];
  printf("constant modulus at 1024-QAM, %d symbols, 37 dB, %d seeds a case; step shift before and after symbol\n"
         "8,000; narrow gear slowed by 0 to 2 shifts; medians over the seeds of the MER against the sent\n"
         "symbols, MER rest and jitter over the %d symbols before each point\n",
         DEPTH_SYMBOLS, SEEDS, TRACE_WINDOW);
  for (int p = 0; p < PROFILES; p++)
    for (int g = 0; g < 4; g++)
      for (size_t s = 0; s < sizeof(steps) / sizeof(steps[0]); s++) {
        /* the slower gears and the phase given with 2^-20, 2^-22 and the schedules only */
        int schedule = steps[s][0] != steps[s][1];
        if (g && !schedule && s != 0 && s != 2) continue;
        static trace_t traces[DEPTH_POINTS][SEEDS];
        for (int seed = 1; seed <= SEEDS; seed++) {
          setup_t u = default_setup();
          u.profile = p;
          u.sequencer = 0;
          u.residual = g == 3 ? 0 : p == 0 ? 0.005 : (seed & 1 ? 0.03 : -0.03);
          u.loop = g != 3;
          u.cma_step = steps[s][0];
          int slow = g == 3 ? 0 : g;
          u.narrow = EQM_GAIN(8, 10 + slow, 12, 19 + 2 * slow);
          channel_t c;
          channel_start(&c, &u, (uint64_t)seed * 101 + p);
          c.forced_mode = EQM_CMA;
          int point = 0;
          for (int n = 0; n < DEPTH_SYMBOLS; n++) {
            if (n == 8000) c.setup.cma_step = steps[s][1];
            channel_symbol(&c);
            sent[n][0] = (int)c.source.line.symbol_re[0];
            sent[n][1] = (int)c.source.line.symbol_im[0];
            decided[n][0] = c.d_re;
            decided[n][1] = c.d_im;
            slicer[n][0] = c.z_re;
            slicer[n][1] = c.z_im;
            if (n + 1 == at[point]) {
              int lag, turn;
              find_lag(sent, decided, n + 1, &lag, &turn);
              trace_window(sent, decided, slicer, n + 1 - TRACE_WINDOW, lag, &traces[point][seed - 1]);
              point++;
            }
          }
        }
        static const char *gears[4] = {"as built", "narrow +1", "narrow +2", "phase given"};
        printf("%-8s %-12s step %d then %d:", profile_names[p], gears[g], steps[s][0], steps[s][1]);
        for (int k = 0; k < DEPTH_POINTS; k++) {
          double mer[SEEDS], rest[SEEDS], jitter[SEEDS];
          for (int i = 0; i < SEEDS; i++) {
            mer[i] = traces[k][i].mer;
            rest[i] = traces[k][i].mer_rest;
            jitter[i] = traces[k][i].jitter;
          }
          printf("  %5.1f %5.1f %4.2f", median(mer, SEEDS), median(rest, SEEDS), median(jitter, SEEDS));
        }
        printf("\n");
        fflush(stdout);
      }
}

static void study_handover(const char *label, const char *variants) {
  static const double levels[] = {37, NOISELESS};
  static int sent[TRACE_SYMBOLS][2], decided[TRACE_SYMBOLS][2];
  static double slicer[TRACE_SYMBOLS][2];
  printf("%s: 1024-QAM through the hand-over: %d symbols of constant modulus, then LMS to %d symbols, both forced,\n"
         "%d seeds a case; residual 0.5%% Rs clean, +-3%% Rs under echoes, unless the variant has none; per window\n"
         "of %d symbols the medians over the seeds of F, the MER against the sent symbols, the MER left after\n"
         "removing the phase of each block of %d symbols, the rms of those phases, the wrong decisions, the\n"
         "distance the feed-forward taps moved since LMS started (dB of their norm) and the share of symbols\n"
         "on the decision-directed phase detector\n",
         label, TRACE_CMA, TRACE_SYMBOLS, SEEDS, TRACE_WINDOW, TRACE_BLOCK);
  printf("%-24s %-8s %-4s %-6s %7s %8s %8s %9s %9s %8s %8s %6s %8s\n", "variant", "profile", "mode", "Es/N0", "window",
         "F", "MER", "MER rest", "jitter", "wrong", "moved", "DD", "settled");
  for (int v = 0; v < TRACE_VARIANTS; v++)
    for (int p = 0; p < PROFILES; p++)
      for (int dfe = 0; dfe < 2; dfe++)
        for (int l = 0; l < 2; l++) {
          if (!strchr(variants, '0' + v)) continue;
          static trace_t traces[TRACE_POINTS][SEEDS];
          int settled = 0;
          for (int seed = 1; seed <= SEEDS; seed++) {
            setup_t u = default_setup();
            u.profile = p;
            u.dfe = dfe;
            u.es_n0 = levels[l];
            u.sequencer = 0;
            int still = v == NO_OFFSET || v == PHASE_GIVEN || v == FROZEN_PHASE_GIVEN;
            u.residual = still ? 0 : p == 0 ? 0.005 : (seed & 1 ? 0.03 : -0.03);
            u.loop = v != PHASE_GIVEN && v != FROZEN_PHASE_GIVEN;
            if (v == FROZEN || v == FROZEN_PHASE_GIVEN) u.lms_entry = u.lms_track = 31;
            if (v == NARROW_SLOW) u.narrow = EQM_GAIN(8, 12, 12, 23);
            channel_t c;
            channel_start(&c, &u, (uint64_t)seed * 101 + p);
            c.forced_mode = EQM_CMA;
            double start_taps[2 * 32], figure_sum = 0;
            long dd_from = 0;
            int point = 0;
            for (int n = 0; n < TRACE_SYMBOLS; n++) {
              if (n == TRACE_CMA) {
                c.forced_mode = EQM_LMS;
                for (int k = 0; k < 32; k++) {
                  start_taps[2 * k] = eqm_tap(0, k, 0);
                  start_taps[2 * k + 1] = eqm_tap(0, k, 1);
                }
                if (v == GIVEN_DECISIONS) find_lag(sent, decided, n, &c.given_lag, &c.given_turn);
              }
              int window_start = point < TRACE_POINTS ? TRACE_CMA + trace_from[point] : -1;
              if (n == window_start) {
                figure_sum = 0;
                dd_from = eqm_stat(STAT_DD);
              }
              channel_symbol(&c);
              sent[n][0] = (int)c.source.line.symbol_re[0];
              sent[n][1] = (int)c.source.line.symbol_im[0];
              decided[n][0] = c.d_re;
              decided[n][1] = c.d_im;
              slicer[n][0] = c.z_re;
              slicer[n][1] = c.z_im;
              if (window_start >= 0 && n >= window_start) figure_sum += eqm_avg(0) >> 8;
              if (window_start >= 0 && n == window_start + TRACE_WINDOW - 1) {
                int lag, turn;
                find_lag(sent, decided, n + 1, &lag, &turn);
                trace_t *t = &traces[point][seed - 1];
                trace_window(sent, decided, slicer, window_start, lag, t);
                t->figure = figure_sum / TRACE_WINDOW;
                t->dd = (double)(eqm_stat(STAT_DD) - dd_from) / TRACE_WINDOW;
                double moved = 0, norm = 0;
                for (int k = 0; k < 32; k++)
                  for (int part = 0; part < 2; part++) {
                    double now = eqm_tap(0, k, part), then = start_taps[2 * k + part];
                    moved += (now - then) * (now - then);
                    norm += then * then;
                  }
                t->moved = n < TRACE_CMA ? -99 : to_db(moved / norm + 1e-12);
                point++;
              }
            }
            settled += (eqm_avg(0) >> 8) < SETTLED;
          }
          char level[16];
          snprintf(level, sizeof(level), l == 1 ? "clean" : "%.0f dB", levels[l]);
          for (int k = 0; k < TRACE_POINTS; k++) {
            double column[7][SEEDS];
            for (int s = 0; s < SEEDS; s++) {
              const trace_t *t = &traces[k][s];
              double values[7] = {t->figure, t->mer, t->mer_rest, t->jitter, t->wrong, t->moved, t->dd};
              for (int i = 0; i < 7; i++) column[i][s] = values[i];
            }
            double m[7];
            for (int i = 0; i < 7; i++) m[i] = median(column[i], SEEDS);
            char settle[16] = "";
            if (k == TRACE_POINTS - 1) snprintf(settle, sizeof(settle), "%d/%d", settled, SEEDS);
            printf("%-24s %-8s %-4s %-6s %7d %8.0f %8.1f %9.1f %9.2f %7.1f%% %8.1f %6.2f %8s\n", variant_names[v],
                   profile_names[p], dfe ? "DFE" : "LE", level, trace_from[k], m[0], m[1], m[2], m[3], m[4],
                   k ? m[5] : 0.0, m[6], settle);
          }
          fflush(stdout);
        }
}

/* ACQUISITION WITH THE SEQUENCER */

#define ACQ_SYMBOLS 40000
#define ACQ_MER 5000

static void study_acquire(const char *label, int narrow_slow) {
  static int sent[ACQ_SYMBOLS][2], decided[ACQ_SYMBOLS][2];
  static double slicer[ACQ_SYMBOLS][2];
  printf("%s: blind acquisition at 1024-QAM with the built-in steps and reset gains, %d symbols, %d seeds a case;\n"
         "LMS after 8 good posts in a row, back after 4 bad ones; residual 0.5%% Rs clean, +-3%% Rs under echoes;\n"
         "settled is the first symbol in LMS with F below %d; MER at end on the decisions over the last %d\n"
         "symbols, and against the sent symbols over the last %d (lowest, median)\n",
         label, ACQ_SYMBOLS, SEEDS, SETTLED, ACQ_MER, TRACE_WINDOW);
  if (narrow_slow) printf("narrow gear slowed by j_n = %d\n", narrow_slow);
  printf("%-8s %-4s %-6s %12s %14s %10s %10s %18s %10s %16s %18s\n", "profile", "mode", "Es/N0", "reached LMS",
         "median to LMS", "latest", "fallbacks", "MER at end", "settled", "median, latest", "sent MER at end");
  static const double levels[] = {37, NOISELESS};
  for (int p = 0; p < PROFILES; p++)
    for (int dfe = 0; dfe < 2; dfe++)
      for (int l = 0; l < 2; l++) {
        double times[SEEDS], mers[SEEDS], settles[SEEDS], true_mers[SEEDS];
        int reached = 0, falls = 0, ended = 0, latest = 0, settled = 0;
        for (int seed = 1; seed <= SEEDS; seed++) {
          setup_t u = default_setup();
          u.profile = p;
          u.dfe = dfe;
          u.es_n0 = levels[l];
          u.residual = p == 0 ? 0.005 : (seed & 1 ? 0.03 : -0.03);
          u.narrow = EQM_GAIN(8, 10 + narrow_slow, 12, 19 + 2 * narrow_slow);
          channel_t c;
          channel_start(&c, &u, (uint64_t)seed * 101 + p);
          double power = 0;
          int settle = -1;
          for (int n = 0; n < ACQ_SYMBOLS; n++) {
            channel_symbol(&c);
            sent[n][0] = (int)c.source.line.symbol_re[0];
            sent[n][1] = (int)c.source.line.symbol_im[0];
            decided[n][0] = c.d_re;
            decided[n][1] = c.d_im;
            slicer[n][0] = c.z_re;
            slicer[n][1] = c.z_im;
            if (n >= ACQ_SYMBOLS - ACQ_MER) power += error_power(&c);
            if (settle < 0 && c.lms && (eqm_avg(0) >> 8) < SETTLED) settle = n;
          }
          int lag, turn;
          trace_t t;
          find_lag(sent, decided, ACQ_SYMBOLS, &lag, &turn);
          trace_window(sent, decided, slicer, ACQ_SYMBOLS - TRACE_WINDOW, lag, &t);
          true_mers[seed - 1] = t.mer;
          if (settle >= 0) settles[settled++] = settle;
          if (c.lms_at >= 0) {
            times[reached++] = c.lms_at;
            latest = c.lms_at > latest ? c.lms_at : latest;
          }
          falls += c.fallbacks;
          if (c.lms) mers[ended++] = to_db(ENERGY * ACQ_MER / power);
        }
        char level[16], mer[40] = "-";
        snprintf(level, sizeof(level), l == 1 ? "clean" : "%.0f dB", levels[l]);
        if (ended) {
          stats_t m = summarize(mers, ended);
          snprintf(mer, sizeof(mer), "%.1f to %.1f dB", m.low, m.high);
        }
        double last_settle = 0;
        for (int i = 0; i < settled; i++) last_settle = settles[i] > last_settle ? settles[i] : last_settle;
        stats_t truth = summarize(true_mers, SEEDS);
        printf("%-8s %-4s %-6s %9d/%2d %14.0f %10d %10d %18s %7d/%2d %8.0f %7.0f %8.1f %4.1f dB\n", profile_names[p],
               dfe ? "DFE" : "LE", level, reached, SEEDS, reached ? median(times, reached) : -1, latest, falls, mer,
               settled, SEEDS, settled ? median(settles, settled) : -1, last_settle, truth.low,
               median(true_mers, SEEDS));
        fflush(stdout);
      }
}

/* LEVEL STEPS */

/* The AGC's level-step and gear rules of the AGC note, in floating point:
   log gains in base-2 units of amplitude, powers of the input rails, slot
   ends every 16 samples (D = 1), the hold flag on every token that meets
   DETECT, DROP or SETTLE. Shaping and matched filter are square-root raised
   cosine at roll-off 0.15 and two samples per symbol, so the equalizer input
   carries the AGC output with its flag and no interpolator. */

#define AGC_SETPOINT 43648.0 /* 1024-QAM, 256 LSBs per level */
#define AGC_SLOT 16
#define AGC_SHIFT 6
#define GAIN_LIMIT 8.0
#define TX_TAPS 81
#define MF_TAPS 41
#define STEP_SPACING 8000 /* symbols between steps */
#define STEP_FIRST 30000
#define STEPS_PER_RUN 4
#define STEP_COUNT_SPAN 1500 /* symbols after a step in which errors are counted */
#define STEP_BUDGET 76
#ifndef RESTORE_SAMPLES_1024
#define RESTORE_SAMPLES_1024 96 /* as the model's, to split the hold */
#endif
/* Level-step variants of the AGC, the AGC note's rules unless a study
   build sets them: samples in the step window before the jump of a step
   up, samples of the short window whose gear update ends the flag after a
   step jump, and a step jump taken at the sample that completes its rule
   instead of at the slot end. */
/* Added to the seed numbers, to check a choice on seeds it was not made on */
#ifndef STEP_SEED_OFFSET
#define STEP_SEED_OFFSET 0
#endif
#ifndef AGC_UP_COUNT
#define AGC_UP_COUNT 8
#endif
#ifndef AGC_SETTLE_COUNT
#define AGC_SETTLE_COUNT 64
#endif
#ifndef AGC_AT_SAMPLE
#define AGC_AT_SAMPLE 0
#endif
/* The step window keeps summing from the detection through SETTLE, and the
   gear update that ends the flag takes its error from it. */
#ifndef AGC_POOL
#define AGC_POOL 0
#endif
/* Largest move of a ramp update (u >= 1) after a step jump, in log2 of
   amplitude, none unless a study build sets it. A gear jump ends the limit,
   so that a start from a wrong gain is not slowed. */
#ifndef AGC_RAMP_LIMIT
#define AGC_RAMP_LIMIT 0
#endif

enum { AGC_IDLE, AGC_DETECT, AGC_SETTLE, AGC_DROP };

typedef struct {
  double gain; /* log2 of the amplitude gain */
  double ps, pl, pf;
  double rise, fall; /* step sums U and D in setpoint powers */
  int cs, cl, cf, u, state, count, limited;
  double out_limit, low_limit;
} agc_t;

static void agc_start(agc_t *a, double input_rms) {
  memset(a, 0, sizeof(*a));
  a->gain = log2(sqrt(AGC_SETPOINT * 1024) / input_rms);
  a->u = 100;
  a->out_limit = 32767;
  a->low_limit = floor(8 * sqrt(AGC_SETPOINT));
}

static double agc_target(const agc_t *a) { return log2(AGC_SETPOINT * 1024) - 2 * a->gain; }

static void agc_set(agc_t *a, double gain) {
  a->gain = gain;
  if (a->gain >= GAIN_LIMIT || a->gain <= -GAIN_LIMIT) {
    a->gain = a->gain > 0 ? GAIN_LIMIT : -GAIN_LIMIT;
    a->state = AGC_IDLE;
  }
}

static void agc_jump(agc_t *a, double error) {
  int keep = AGC_POOL && a->state != AGC_SETTLE;
  a->limited = 1;
  a->u = 0;
  a->ps = a->pl = 0;
  a->cs = a->cl = 0;
  if (!keep) {
    a->pf = 0;
    a->cf = 0;
  }
  a->state = AGC_SETTLE;
  agc_set(a, a->gain + error / 2);
}

static void agc_slot_end(agc_t *a) {
  double ef = a->cf ? agc_target(a) - log2(a->pf / a->cf) : 0;
  if ((a->state == AGC_DETECT && a->cf >= AGC_UP_COUNT) || a->state == AGC_DROP) {
    agc_jump(a, ef);
    return;
  }
  if (a->state == AGC_SETTLE && a->cf >= 16 && fabs(ef) >= 2) {
    agc_jump(a, ef);
    return;
  }
  if (a->state == AGC_DETECT) return;
  int was_settle = a->state == AGC_SETTLE;
  if (a->cs >= (was_settle ? AGC_SETTLE_COUNT : 64)) {
    double es = agc_target(a) - log2(a->ps / a->cs);
    double pl = AGC_POOL && was_settle ? a->pf : a->pl + a->ps;
    int cl = AGC_POOL && was_settle ? a->cf : a->cl + a->cs;
    double el = agc_target(a) - log2(pl / cl);
    int window = AGC_POOL && was_settle ? 0 : 64 << (a->u < 6 ? a->u : 6);
    int jump = 0;
    if (fabs(es) >= 2) {
      agc_set(a, a->gain + es / 2);
      a->limited = 0;
      a->u = 0;
      a->pl = 0;
      a->cl = 0;
      jump = 1;
    } else if (cl >= window && a->u >= 6 && fabs(el) >= 0.375) {
      agc_set(a, a->gain + el / 2);
      a->limited = 0;
      a->u = 0;
      a->pl = a->pf = 0;
      a->cl = a->cf = 0;
      a->state = AGC_SETTLE;
      jump = 1;
    } else if (cl >= window) {
      int k = 0;
      if (a->u >= 1) {
        int v = a->u - 2 > 1 ? a->u - 2 : 1;
        k = (int)floor(log2(v));
        k = k < 1 ? 1 : (k > AGC_SHIFT ? AGC_SHIFT : k);
      }
      double move = el / 2 / (1 << k);
      if (AGC_RAMP_LIMIT > 0 && a->limited && a->u >= 1) move = fmax(-AGC_RAMP_LIMIT, fmin(AGC_RAMP_LIMIT, move));
      agc_set(a, a->gain + move);
      a->u = a->u < 65535 ? a->u + 1 : 65535;
      a->pl = 0;
      a->cl = 0;
    } else {
      a->pl = pl;
      a->cl = cl;
    }
    a->ps = 0;
    a->cs = 0;
    if (was_settle && !jump) a->state = AGC_IDLE;
  }
  if (was_settle && ((!AGC_POOL && a->cf >= 16) || a->state == AGC_IDLE)) {
    a->pf = 0;
    a->cf = 0;
  }
}

/* One input sample: the output rails and the token's hold flag */
static int agc_sample(agc_t *a, double in_re, double in_im, double *out_re, double *out_im) {
  double g = pow(2, a->gain), power = in_re * in_re + in_im * in_im;
  double y_re = fmax(-32768, fmin(32767, round(in_re * g)));
  double y_im = fmax(-32768, fmin(32767, round(in_im * g)));
  int outside = fabs(y_re) >= a->out_limit || fabs(y_im) >= a->out_limit;
  int low = fabs(y_re) < a->low_limit && fabs(y_im) < a->low_limit;
  int before = a->state;
  int armed = a->state == AGC_IDLE && a->u >= 1, run_armed = armed && a->gain < GAIN_LIMIT;
  /* step sums at two samples per symbol: drifts 2 and 5/16, limits 10 and 4 */
  double level = (y_re * y_re + y_im * y_im) / (AGC_SETPOINT * 1024);
  double rise = a->rise + level - 2, fall = a->fall + 5.0 / 16 - level;
  int rise_detect = armed && rise >= 10, fall_detect = run_armed && fall >= 4;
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
  if (AGC_AT_SAMPLE && ((a->state == AGC_DETECT && a->cf >= AGC_UP_COUNT) || a->state == AGC_DROP))
    agc_jump(a, agc_target(a) - log2(a->pf / a->cf));
  if (++a->count == AGC_SLOT) {
    a->count = 0;
    agc_slot_end(a);
  }
  *out_re = y_re;
  *out_im = y_im;
  return flag;
}

enum { PART_DETECT, PART_SPAN, PART_RESTORE, PART_AFTER, PARTS };
enum { AMP_END, AMP_EARLY, AMP_LATE, AMP_FIRST, AMP_SECOND, AMP_AGC_AFTER, AMPS };
#define AMP_BLOCK 32

typedef struct {
  int steps, slips, unlocked, fallbacks, wrong_total, wrong_worst, after_hold, last_worst, flagged_worst, held_worst;
  int part_total[PARTS], part_worst[PARTS]; /* wrong symbols in detection, span, restore and after */
  double gain_error_worst; /* dB at the slicer when the hold ends */
  long first_total, flagged_total; /* samples from the step to the AGC's first correction, and flagged */
  /* amplitude errors in dB: at the slicer over the last 16 held symbols, in blocks of AMP_BLOCK symbols
     over the 256 and the 257th to 1,024th symbols after the hold, of the AGC after its first and second
     correction, and every move of the AGC after the last held decision */
  double amp_sq[AMPS], amp_worst[AMPS];
  int amp_count[AMPS];
  double amp_values[AMPS][2 * SEEDS * STEPS_PER_RUN * 1024 / AMP_BLOCK];
  int wrong[2 * SEEDS * STEPS_PER_RUN];
} step_result_t;

static void amp_add(step_result_t *r, int which, double db) {
  r->amp_sq[which] += db * db;
  if (r->amp_count[which] < (int)(sizeof(r->amp_values[0]) / sizeof(double)))
    r->amp_values[which][r->amp_count[which]] = fabs(db);
  r->amp_count[which]++;
  if (fabs(db) > fabs(r->amp_worst[which])) r->amp_worst[which] = db;
}

/* Steps of 20 dB between input RMS levels of 600 and 6,000, alternately
   up and down, at sample offsets that move against the AGC's slots. The
   channel acquires in constant modulus and runs LMS before the first. */
static void step_run(int dfe, double es_n0, uint64_t seed, step_result_t *r) {
  double tx[TX_TAPS], mf[MF_TAPS];
  srrc(tx, TX_TAPS, 0.15);
  srrc(mf, MF_TAPS, 0.15);
  double peak = 0;
  for (int k = 0; k < MF_TAPS; k++) peak += tx[k + (TX_TAPS - MF_TAPS) / 2] * mf[MF_TAPS - 1 - k];
  for (int k = 0; k < MF_TAPS; k++) mf[k] /= peak * sqrt(2);

  double level = 600, amplitude = sqrt(2 / ENERGY);
  double noise = es_n0 >= NOISELESS ? 0 : sqrt(ENERGY * amplitude * amplitude / (2 * pow(10, es_n0 / 10)));
  agc_t agc;
  agc_start(&agc, level);
  seed_random(seed, 12345, 8);
  eqm_reset(0);

  enum { SYMBOL_RING = 4096 };
  static int sent_re[SYMBOL_RING], sent_im[SYMBOL_RING];
  double tx_re[TX_TAPS] = {0}, tx_im[TX_TAPS] = {0}, mf_re[MF_TAPS] = {0}, mf_im[MF_TAPS] = {0};
  int total = STEP_FIRST + STEPS_PER_RUN * STEP_SPACING;
  int step_at[STEPS_PER_RUN];
  for (int s = 0; s < STEPS_PER_RUN; s++) step_at[s] = 2 * (STEP_FIRST + s * STEP_SPACING) + (int)(uniform() * 32);
  int step_index = 0, lag = -1, rotation = 0;
  int counting = -1, wrong = 0, last_wrong = 0, last_held = -1, flagged = 0;
  double gain_error = 0;
  int holding = 0, last_match = 0, good_run = 0, bad_run = 0, lms = 0, before = 0, part[PARTS] = {0};
  double agc_last = 0, amp_before = 0, block_re = 0, block_a2 = 0, held_re = 0, held_a2 = 0;
  int agc_moves = 0, hold_end = -1, first_move = -1, falls_before = r->fallbacks;
  double end_error = 0;

  for (int t = 0; t < 2 * total; t++) {
    int on_time = (t & 1) == 0;
    if (on_time) {
      int m = t / 2;
      sent_re[m % SYMBOL_RING] = draw_level(LEVELS);
      sent_im[m % SYMBOL_RING] = draw_level(LEVELS);
      if (m % SLOT == 0) {
        if (m > 0) {
          int post = eqm_lock(0, ENTER, EXIT);
          good_run = post & 1 ? good_run + 1 : (post & 2 ? 0 : good_run);
          bad_run = post & 2 ? bad_run + 1 : (post & 1 ? 0 : bad_run);
          if (!lms && good_run >= 8) lms = 1;
          if (lms && bad_run >= 4) {
            lms = 0;
            if (m > STEP_FIRST) r->fallbacks++;
          }
        }
        eqm_slot(0, ORDER, dfe, lms ? EQM_LMS : EQM_CMA, 0, 0, 1, 0, EQM_GAIN(6, 7, 7, 13), EQM_GAIN(8, 10, 12, 19),
                 EQM_GAIN(13, 13, 11, 20), 10);
      }
    }
    memmove(&tx_re[1], &tx_re[0], sizeof(double) * (TX_TAPS - 1));
    memmove(&tx_im[1], &tx_im[0], sizeof(double) * (TX_TAPS - 1));
    tx_re[0] = on_time ? sent_re[(t / 2) % SYMBOL_RING] : 0;
    tx_im[0] = on_time ? sent_im[(t / 2) % SYMBOL_RING] : 0;
    double s_re = 0, s_im = 0;
    for (int k = 0; k < TX_TAPS; k++) {
      s_re += tx[k] * tx_re[k];
      s_im += tx[k] * tx_im[k];
    }
    s_re = (s_re * amplitude + noise * gaussian()) * level;
    s_im = (s_im * amplitude + noise * gaussian()) * level;

    if (step_index < STEPS_PER_RUN && t == step_at[step_index]) {
      level = level > 1000 ? 600 : 6000;
      counting = t;
      if (before > 10) {
        printf("  skipped: seed %d, step %d, %d wrong in the 1,000 symbols before it\n", (int)(seed / 7919), step_index,
               before);
        r->unlocked++;
        counting = -1;
        step_index++;
      }
      before = 0;
      wrong = 0;
      memset(part, 0, sizeof(part));
      agc_moves = 0;
      hold_end = -1;
      first_move = -1;
      block_re = block_a2 = held_re = held_a2 = 0;
      last_wrong = 0;
      last_held = -1;
      flagged = 0;
      holding = 0;
    }
    double a_re, a_im;
    int flag = agc_sample(&agc, s_re, s_im, &a_re, &a_im);
    flagged += counting >= 0 && flag;
    if (agc.gain != agc_last && counting >= 0) {
      double db = 20 * log10(pow(2, agc.gain) * level / sqrt(AGC_SETPOINT * 1024));
      if (agc_moves < 2) amp_add(r, AMP_FIRST + agc_moves, db);
      if (!agc_moves) first_move = t;
      if (hold_end >= 0) amp_add(r, AMP_AGC_AFTER, 20 * log10(pow(2, agc.gain - agc_last)));
      agc_moves++;
    }
    agc_last = agc.gain;

    memmove(&mf_re[1], &mf_re[0], sizeof(double) * (MF_TAPS - 1));
    memmove(&mf_im[1], &mf_im[0], sizeof(double) * (MF_TAPS - 1));
    mf_re[0] = a_re;
    mf_im[0] = a_im;
    double m_re = 0, m_im = 0;
    for (int k = 0; k < MF_TAPS; k++) {
      m_re += mf[k] * mf_re[k];
      m_im += mf[k] * mf_im[k];
    }
    int z_re, z_im, d_re, d_im, held, post_valid, post;
    int made = eqm_sample(0, 1, clamp16(lround(m_re)), clamp16(lround(m_im)), on_time, flag, EQM_NO_RESTART, &z_re,
                          &z_im, &d_re, &d_im, &held, &post_valid, &post);
    if (!made) continue;
    int m = t / 2;

    decision_push(d_re, d_im);

    /* delay and quarter turn of the decisions, found once in LMS */
    if (lag < 0 && m == STEP_FIRST - 1200) {
      int best = 1 << 30;
      for (int l = 0; l < 200; l++)
        for (int q = 0; q < 4; q++) {
          int errors = 0;
          for (int j = 0; j < 64; j++) {
            int k = (m - l - j) % SYMBOL_RING;
            int x = sent_re[k], y = sent_im[k];
            for (int turn = 0; turn < q; turn++) {
              int w = x;
              x = -y;
              y = w;
            }
            errors += x != decision_at(j, 0) || y != decision_at(j, 1);
          }
          if (errors < best) {
            best = errors;
            lag = l;
            rotation = q;
          }
        }
    }
    if (lag >= 0 && counting < 0 && step_index < STEPS_PER_RUN && m > step_at[step_index] / 2 - 1000) {
      int k0 = (m - lag) % SYMBOL_RING, x0 = sent_re[k0], y0 = sent_im[k0], hit = 0;
      for (int turn = 0; turn < 4; turn++) {
        hit |= x0 == d_re && y0 == d_im;
        int w = x0;
        x0 = -y0;
        y0 = w;
      }
      before += !hit;
      /* amplitude at the slicer before the step, on the decisions, as the reference */
      if (m > step_at[step_index] / 2 - 256) amp_before += (z_re * (double)d_re + z_im * (double)d_im) / 512.0 /
                                                           (d_re * d_re + d_im * d_im) / 256.0;
      else
        amp_before = 0;
    }
    if (lag < 0 || counting < 0) continue;

    /* a quarter-turn slip costs one symbol after the differential
       decoding, so a decision is wrong only if no turn of the sent point
       matches it */
    int k = (m - lag) % SYMBOL_RING;
    int x = sent_re[k], y = sent_im[k], match = -1;
    for (int turn = 0; turn < 4; turn++) {
      if (x == d_re && y == d_im) match = (turn + 4 - rotation) % 4;
      int w = x;
      x = -y;
      y = w;
    }
    if (match > 0 && match == last_match) {
      r->slips++;
      rotation = (rotation + match) % 4;
    }
    last_match = match;
    int since = m - counting / 2;
    if (held) {
      last_held = since;
      holding = 1;
    } else if (holding) {
      holding = 0;
      double slicer = 0;
      for (int i = 0; i < 4; i++) slicer += eqm_gain(0, i) / 4.0 / 262144.0;
      gain_error = 20 * log10(pow(2, agc.gain) * level / sqrt(AGC_SETPOINT * 1024) * slicer);
    }
    /* amplitude at the slicer against the sent point, every symbol */
    {
      int ar = sent_re[k], ai = sent_im[k];
      for (int turn = 0; turn < rotation; turn++) {
        int w = ar;
        ar = -ai;
        ai = w;
      }
      double re = (z_re * (double)ar + z_im * (double)ai) / 512.0, a2 = ar * ar + ai * ai;
      if (held && eqm_loop(0, 4) <= 32) {
        held_re += re;
        held_a2 += a2;
      }
      if (!held && last_held >= 0) {
        if (hold_end < 0) {
          hold_end = since;
          end_error = held_a2 > 0 ? 20 * log10(held_re / held_a2 / amp_before) : 0;
          if (held_a2 > 0) amp_add(r, AMP_END, end_error);
        }
        block_re += re;
        block_a2 += a2;
        int after = since - hold_end + 1;
        if (after % AMP_BLOCK == 0 && after <= 1024) {
          amp_add(r, after <= 256 ? AMP_EARLY : AMP_LATE, 20 * log10(block_re / block_a2 / amp_before));
          block_re = block_a2 = 0;
        }
      }
    }
    if (match < 0) {
      /* a symbol whose centre sample left the AGC before its first correction
         counts to detection */
      int detect = first_move < 0 || t - MF_TAPS / 2 - 16 < first_move;
      part[detect ? PART_DETECT
                  : held ? (eqm_loop(0, 4) > RESTORE_SAMPLES_1024 ? PART_SPAN : PART_RESTORE) : PART_AFTER]++;
      wrong++;
      last_wrong = since;
      if (last_held >= 0 && !held) r->after_hold++;
    }
    if (since == STEP_COUNT_SPAN) {
      if (wrong > STEP_BUDGET)
        printf("  over budget: seed %d, step %d %s, wrong %d (%d, %d, %d, %d), slicer at hold end %+.2f dB, "
               "%d fallbacks in the run so far\n",
               (int)(seed / 7919), step_index, level > 1000 ? "up" : "down", wrong, part[0], part[1], part[2],
               part[3], end_error, r->fallbacks - falls_before);
      r->wrong[r->steps++] = wrong;
      r->first_total += first_move - counting;
      r->flagged_total += flagged;
      r->wrong_total += wrong;
      for (int i = 0; i < PARTS; i++) {
        r->part_total[i] += part[i];
        r->part_worst[i] = part[i] > r->part_worst[i] ? part[i] : r->part_worst[i];
      }
      r->wrong_worst = wrong > r->wrong_worst ? wrong : r->wrong_worst;
      r->last_worst = last_wrong > r->last_worst ? last_wrong : r->last_worst;
      r->held_worst = last_held > r->held_worst ? last_held : r->held_worst;
      r->flagged_worst = flagged > r->flagged_worst ? flagged : r->flagged_worst;
      r->gain_error_worst = fabs(gain_error) > fabs(r->gain_error_worst) ? gain_error : r->gain_error_worst;
      counting = -1;
      step_index++;
    }
  }
}

static void study_step(const char *label) {
  static const double levels[] = {NOISELESS, 37};
  printf("%s: 20 dB level steps at 1024-QAM, up and down alternately, %d per run, %d seeds a case; wrong\n"
         "symbols over the %d symbols after each step, budget %d; runs not locked before a step are skipped\n",
         label, STEPS_PER_RUN, SEEDS, STEP_COUNT_SPAN, STEP_BUDGET);
  printf("%-4s %-6s %6s %16s %10s %12s %16s %14s %14s %16s %6s %11s %10s\n", "mode", "Es/N0", "steps", "wrong mean (max)",
         "over budget", "after hold", "last wrong, max", "held to, max", "flag samples", "gain error, max", "slips", "not locked", "fallbacks");
  for (int dfe = 0; dfe < 2; dfe++)
    for (int l = 0; l < 2; l++) {
      static step_result_t r;
      memset(&r, 0, sizeof(r));
      for (int seed = 1; seed <= SEEDS; seed++) step_run(dfe, levels[l], (uint64_t)(seed + STEP_SEED_OFFSET) * 7919, &r);
      int over = 0;
      for (int i = 0; i < r.steps; i++) over += r.wrong[i] > STEP_BUDGET;
      char level[16];
      snprintf(level, sizeof(level), l == 0 ? "clean" : "%.0f dB", levels[l]);
      double steps = r.steps ? r.steps : 1;
      printf("%-4s %-6s %6d %9.1f (%4d) %10d %12d %16d %14d %14d %13.2f dB %6d %11d %10d\n", dfe ? "DFE" : "LE",
             level, r.steps, r.wrong_total / steps, r.wrong_worst, over, r.after_hold, r.last_worst, r.held_worst,
             r.flagged_worst, r.gain_error_worst, r.slips, r.unlocked, r.fallbacks);
      printf("%11s wrong in detection %.1f (%d), in the span %.1f (%d), in the restore %.1f (%d), "
             "after the hold %.1f (%d)\n", "", r.part_total[0] / steps, r.part_worst[0], r.part_total[1] / steps,
             r.part_worst[1], r.part_total[2] / steps, r.part_worst[2], r.part_total[3] / steps, r.part_worst[3]);
      printf("%11s samples from the step to the AGC's first correction %.1f, flagged %.1f, means\n", "",
             r.first_total / steps, r.flagged_total / steps);
      static const char *amp_names[AMPS] = {"slicer, end of hold", "slicer, 256 after", "slicer, 257 to 1,024 after",
                                            "AGC, first correction", "AGC, second correction", "AGC moves after hold"};
      for (int i = 0; i < AMPS; i++) {
        int count = r.amp_count[i];
        double middle = count ? median(r.amp_values[i], count) : 0;
        double high = count ? r.amp_values[i][(int)(0.9 * (count - 1))] : 0;
        printf("%11s amplitude error, %-28s rms %.3f dB, magnitude median %.3f dB, 90%% %.3f dB, largest %+.2f dB, "
               "%d values\n", "", amp_names[i], count ? sqrt(r.amp_sq[i] / count) : 0, middle, high, r.amp_worst[i],
               count);
      }
      fflush(stdout);
    }
}

int main(int argc, char **argv) {
  const char *what = argc > 1 ? argv[1] : "";
  if (!strcmp(what, "cma")) {
    study_cma();
    study_rotating();
  } else if (!strcmp(what, "lms")) {
    study_lms();
  } else if (!strcmp(what, "phase")) {
    study_phase();
  } else if (!strcmp(what, "gears")) {
    study_gears();
  } else if (!strcmp(what, "acquire")) {
    study_acquire(argc > 2 ? argv[2] : "model", argc > 3 ? atoi(argv[3]) : 0);
  } else if (!strcmp(what, "depth")) {
    study_depth();
  } else if (!strcmp(what, "handover")) {
    study_handover(argc > 2 ? argv[2] : "model", argc > 3 ? argv[3] : "0123456");
  } else if (!strcmp(what, "step")) {
    study_step(argc > 2 ? argv[2] : "model");
  } else {
    fprintf(stderr, "usage: %s cma|lms|phase|gears|acquire|step [label]\n", argv[0]);
    return 2;
  }
  return 0;
}
