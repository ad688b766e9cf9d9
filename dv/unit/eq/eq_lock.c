#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eq_model.h"
#include "eq_study.h"

/* Blind acquisition of the equalizer model on a clean channel at every
   order, with the sequencer's LMS rule, counting the events that make
   LOCK.CARRIER and LOCK.EQ_DD fall again. unit.mk links it with study builds
   of the model, and the third argument delays the count of good posts until
   the narrow gear has held for that many symbols. */

#define SEEDS 8
#define SYMBOLS 30000
#define SLOT 8 /* symbols of a slot */
#define ENTER 12288
#define EXIT 16384

/* LMS from 8 good posts in a row, back after 4 bad ones, as the sequencer
   runs it. After the first narrow gear each run counts the losses of the
   narrow gear, those that last 16 posts or more (a LOCK.CARRIER fall), and
   the returns from LMS to constant modulus (an EQ_DD fall). */
typedef struct {
  int first_narrow; /* post of the first narrow gear, -1 for none */
  int long_losses;
  int losses;
  int fallbacks;
  int lms_at;
  int in_lms;
} lock_t;

/* dwell: symbols of narrow gear before a good post counts, 0 as built */
static lock_t run(int order, int dfe, double residual, int dwell, uint64_t seed) {
  lock_t r = {-1, 0, 0, 0, -1, 0};
  symbol_line_t line = {0};
  int good_run = 0, bad_run = 0, lms = 0, gear = 0, wide_posts = 0, counted = 0, narrow_age = 0;
  seed_random(seed, 999, 0);
  eqm_reset(0);
  eqs_start(0, residual / 2);
  for (int k = 0; k < LINE_HISTORY; k++) draw_symbol(order, &line.symbol_re[k], &line.symbol_im[k]);
  for (int n = 0; n < SYMBOLS; n++) {
    if (n % SLOT == 0) {
      if (n > 0) {
        int post = eqm_lock(0, ENTER, EXIT);
        narrow_age = eqm_loop(0, 2) ? narrow_age + SLOT : 0;
        if (narrow_age < dwell) post &= ~1;
        if (post & 1) { good_run++; bad_run = 0; }
        else if (post & 2) { bad_run++; good_run = 0; }
        if (!lms && good_run >= 8) { lms = 1; if (r.lms_at < 0) r.lms_at = n; }
        else if (lms && bad_run >= 4) { lms = 0; r.fallbacks++; }
        int now = eqm_loop(0, 2);
        if (now && !gear && r.first_narrow < 0) r.first_narrow = n;
        if (!now && gear) { r.losses++; wide_posts = 0; counted = 0; }
        if (!now && r.first_narrow >= 0) { wide_posts++; if (wide_posts >= 16 && !counted) { r.long_losses++; counted = 1; } }
        gear = now;
      }
      eqs_slot(0, 1);
      eqm_slot(0, order, dfe, lms ? EQM_LMS : EQM_CMA, 0, 0, 1, 1, EQM_GAIN(6, 7, 7, 13), EQM_GAIN(8, 10, 12, 19),
               EQM_GAIN(13, 13, 11, 20), 10);
    }
    double symbol_re, symbol_im;
    draw_symbol(order, &symbol_re, &symbol_im);
    line_push(&line, symbol_re, symbol_im);
    for (int half = 0; half < 2; half++) {
      line_sample(&line, half);
      int in_re = clamp16(lround(512 * line.clean_re[LINE_MAIN]));
      int in_im = clamp16(lround(512 * line.clean_im[LINE_MAIN]));
      int rot_re, rot_im, s_re, s_im, d_re, d_im, held, post_valid, post;
      eqs_rotate(0, in_re, in_im, &rot_re, &rot_im);
      eqm_sample(0, 1, rot_re, rot_im, half == 0, 0, EQM_NO_RESTART, &s_re, &s_im, &d_re, &d_im, &held, &post_valid, &post);
      if (post_valid) eqs_post(0, post);
    }
  }
  r.in_lms = lms;
  return r;
}

int main(int argc, char **argv) {
  const char *label = argc > 1 ? argv[1] : "model";
  int seeds = argc > 2 ? atoi(argv[2]) : SEEDS;
  int dwell = argc > 3 ? atoi(argv[3]) : 0;
  static const double residuals[] = {0.002, 0.005, 0.01, 0.02};
  printf("%s: clean channel, %d symbols a run, %d seeds at each of the residuals 0.2, 0.5, 1 and 2%% Rs (sign by seed),\n"
         "linear and decision feedback, good posts counted after %d symbols of narrow gear\n", label, SYMBOLS, seeds, dwell);
  printf("%-8s %5s %6s %9s %8s %10s %8s %9s\n", "order", "runs", "narrow", "lost 16+", "losses", "EQ_DD fall", "to LMS", "LMS end");
  for (int order = 0; order <= 4; order++) {
    int runs = 0, narrow = 0, longl = 0, losses = 0, falls = 0, reached = 0, ended = 0;
    for (int dfe = 0; dfe < 2; dfe++)
      for (int k = 0; k < 4; k++)
        for (int seed = 1; seed <= seeds; seed++) {
          lock_t r = run(order, dfe, residuals[k] * (seed & 1 ? 1 : -1), dwell, (uint64_t)seed * 53 + k * 7 + dfe);
          runs++;
          narrow += r.first_narrow >= 0;
          longl += r.long_losses;
          losses += r.losses;
          falls += r.fallbacks;
          reached += r.lms_at >= 0;
          ended += r.in_lms;
        }
    printf("%-8s %5d %6d %9d %8d %10d %8d %9d\n", order_names[order], runs, narrow, longl, losses, falls, reached,
           ended);
    fflush(stdout);
  }
  return 0;
}
