#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eq_model.h"
#include "eq_study.h"

/* Blind acquisition of the equalizer model at 32- and 128-QAM on the
   top-level echo profiles and at the pull-in corner: constant modulus with
   the phase loop from the start, LMS after 8 good lock posts in a row, back
   after 4 bad ones, as the sequencer runs it. The same program is linked with
   the present model and with the model of an earlier build (see unit.mk), so
   both detectors meet the same channels. */

#define SEEDS 16
#define SYMBOLS 30000
#define SLOT 8 /* symbols of a slot */
#define ENTER 12288
#define EXIT 16384
#define MER_SYMBOLS 2000
#define PROFILES 4

static const char *profile_names[PROFILES] = {"corner", "in-span", "long", "far"};

/* echoes of the top-level profiles (main path 6 samples late) */
static const echo_profile_t profiles[PROFILES] = {
    {0, {0}, {0}, {0}},
    {3, {-4, 4, 9}, {0.07, -0.12, 0.04}, {-0.07, 0.12, 0.04}},
    {4, {-4, 4, 9, 14}, {0.07, -0.12, 0.04, 0.0}, {-0.07, 0.12, 0.04, -0.178}},
    {4, {-4, 4, 9, 19}, {0.07, -0.12, 0.04, -0.0398}, {-0.07, 0.12, 0.04, 0.0398}},
};

#define FORCED_AFTER 5000  /* symbols of LMS before a forced fallback */
#define FORCED_SYMBOLS 3000 /* of constant modulus */

typedef struct {
  int lms_at;     /* symbol of the first switch to LMS, -1 for none */
  int reentry;    /* symbols from the forced fallback to the last with f held, -1 for none held */
  int in_lms;     /* in LMS at the end */
  int fallbacks;  /* returns to constant modulus */
  double mer;     /* dB over the last MER_SYMBOLS */
} result_t;

/* residual: carrier offset at the equalizer input in cycles per symbol */
static result_t run(int order, int dfe, int profile, double residual, double es_n0, uint64_t seed) {
  result_t r = {-1, -1, 0, 0, 0};
  int forced_at = -1;
  const echo_profile_t *p = &profiles[profile];
  symbol_line_t line = {0};
  double sigma = 512 * sqrt(order_energy[order] / 2 * pow(10, -es_n0 / 10));
  double power = 0;
  int good_run = 0, bad_run = 0, lms = 0;
  seed_random(seed, 12345, 0);
  eqm_reset(0);
  eqs_start(0, residual / 2);
  /* symbols run 8 ahead, so pre-echoes and the mid sample see the future */
  for (int k = 0; k < LINE_HISTORY; k++) draw_symbol(order, &line.symbol_re[k], &line.symbol_im[k]);
  for (int n = 0; n < SYMBOLS; n++) {
    if (n % SLOT == 0) {
      if (n > 0) {
        int post = eqm_lock(0, ENTER, EXIT);
        if (post & 1) {
          good_run++;
          bad_run = 0;
        } else if (post & 2) {
          bad_run++;
          good_run = 0;
        }
        if (!lms && good_run >= 8) {
          lms = 1;
          if (r.lms_at < 0) r.lms_at = n;
        } else if (lms && bad_run >= 4 && !(forced_at >= 0 && n < forced_at + FORCED_SYMBOLS + SLOT)) {
          lms = 0;
          r.fallbacks++;
        }
      }
      /* one forced fallback of FORCED_SYMBOLS after FORCED_AFTER symbols of LMS */
      if (forced_at < 0 && r.lms_at >= 0 && lms && n >= r.lms_at + FORCED_AFTER) forced_at = n;
      int forced = forced_at >= 0 && n < forced_at + FORCED_SYMBOLS;
      /* f holds while the fallback flag is up and the gear is wide */
      if (forced && n > forced_at && eqm_loop(0, 14) && eqm_loop(0, 2) == 0) r.reentry = n - forced_at;
      eqs_slot(0, 1);
      eqm_slot(0, order, dfe, lms && !forced ? EQM_LMS : EQM_CMA, 0, 0, 1, 1, EQM_GAIN(6, 7, 7, 13), EQM_GAIN(8, 10, 12, 19),
               EQM_GAIN(13, 13, 11, 20), 10);
    }
    double symbol_re, symbol_im;
    draw_symbol(order, &symbol_re, &symbol_im);
    line_push(&line, symbol_re, symbol_im);
    /* two T/2 samples of the symbol LINE_SYMBOL back, on time and half a symbol later */
    for (int half = 0; half < 2; half++) {
      line_sample(&line, half);
      double yr, yi;
      line_echo(&line, p, &yr, &yi);
      int in_re = clamp16(lround(512 * yr + sigma * gaussian()));
      int in_im = clamp16(lround(512 * yi + sigma * gaussian()));
      int rot_re, rot_im, s_re, s_im, d_re, d_im, held, post_valid, post;
      eqs_rotate(0, in_re, in_im, &rot_re, &rot_im);
      if (eqm_sample(0, 1, rot_re, rot_im, half == 0, 0, EQM_NO_RESTART, &s_re, &s_im, &d_re, &d_im, &held,
                     &post_valid, &post)) {
        if (n >= SYMBOLS - MER_SYMBOLS) power += pow(d_re * 512.0 - s_re, 2) + pow(d_im * 512.0 - s_im, 2);
      }
      if (post_valid) eqs_post(0, post);
    }
  }
  r.in_lms = lms;
  r.mer = 10 * log10(order_energy[order] * 512.0 * 512.0 * MER_SYMBOLS / (power > 0 ? power : 1));
  return r;
}

int main(int argc, char **argv) {
  const char *label = argc > 1 ? argv[1] : "model";
  double es_n0 = 30;
  printf("%s: blind start, %d symbols, Es/N0 %.0f dB, %d seeds a case; residual 0.5%% Rs at the corner and\n"
         "+-3%% Rs (sign by seed) under echoes; LMS from 8 good posts in a row, back after 4 bad ones\n",
         label, SYMBOLS, es_n0, SEEDS);
  printf("A forced fallback of %d symbols comes %d symbols after the first switch to LMS; re-entry is the\n"
         "median time from it to the last symbol with f held, over the acquisitions that held f (their count)\n",
         FORCED_SYMBOLS, FORCED_AFTER);
  printf("%-8s %-4s %-8s %9s %9s %11s %10s %14s %9s\n", "order", "mode", "profile", "to LMS", "in LMS", "median LMS",
         "fallbacks", "MER at end", "re-entry");
  for (int order = 1; order <= 3; order += 2)
    for (int dfe = 0; dfe < 2; dfe++)
      for (int profile = 0; profile < PROFILES; profile++) {
        int reached = 0, ended = 0, falls = 0, times[SEEDS], count = 0, entries[SEEDS], entered = 0;
        double low = 1e9, high = -1e9;
        for (int seed = 1; seed <= SEEDS; seed++) {
          double residual = profile == 0 ? 0.005 : (seed & 1 ? 0.03 : -0.03);
          result_t r = run(order, dfe, profile, residual, es_n0, (uint64_t)seed * 100 + profile);
          reached += r.lms_at >= 0;
          ended += r.in_lms;
          falls += r.fallbacks;
          if (r.lms_at >= 0) times[count++] = r.lms_at;
          if (r.reentry >= 0) entries[entered++] = r.reentry;
          if (r.in_lms) {
            low = r.mer < low ? r.mer : low;
            high = r.mer > high ? r.mer : high;
          }
        }
        for (int a = 0; a < count; a++)
          for (int b = a + 1; b < count; b++)
            if (times[b] < times[a]) {
              int x = times[a];
              times[a] = times[b];
              times[b] = x;
            }
        for (int a = 0; a < entered; a++)
          for (int b = a + 1; b < entered; b++)
            if (entries[b] < entries[a]) {
              int x = entries[a];
              entries[a] = entries[b];
              entries[b] = x;
            }
        char mer[32] = "-";
        if (ended) snprintf(mer, sizeof(mer), "%.1f to %.1f", low, high);
        printf("%-8s %-4s %-8s %6d/%2d %6d/%2d %11d %10d %14s %5d (%d)\n", order_names[order], dfe ? "DFE" : "LE",
               profile_names[profile], reached, SEEDS, ended, SEEDS, count ? times[count / 2] : -1, falls, mer,
               entered ? entries[entered / 2] : -1, entered);
        fflush(stdout);
      }
  return 0;
}
