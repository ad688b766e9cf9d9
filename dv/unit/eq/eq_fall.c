#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eq_model.h"
#include "eq_study.h"

/* Frame-lock falls on a locked channel of the equalizer model: the
   sequencer's LMS rule as in eq_lock.c, and from FIRST_FALL symbols on, each
   FALL_SPACING symbols and only while the loop is handed over, a forced
   return to constant modulus, from which the channel goes back to LMS after
   8 good posts. Each fall is judged by the decision error figure at
   JUDGE_END symbols after it and by the constellation's turn over the JUDGE
   symbols before that, from the fourth power of the slicer input, which
   only the square orders make a measure of the turn. Arguments: label,
   seeds, and an MER in dB for white noise (clean without). */

#define SEEDS 16
#define FALLS 6
#define FALL_SPACING 6000
#define FIRST_FALL 16000 /* symbols before the first fall */
#define SLOT 8
#define ENTER 12288
#define EXIT 16384
#define JUDGE 1000
#define JUDGE_END 4000
#define STUCK_FIGURE 2048 /* an eighth of a level squared */

typedef struct {
  int falls;    /* forced falls judged */
  int stuck;    /* figure above STUCK_FIGURE at the judgement */
  int dd_falls; /* returns to constant modulus on bad posts after a forced fall */
  int worst;    /* largest figure at a judgement */
  int peak;     /* largest figure between a fall and its judgement */
  double turn;  /* largest turn at a judgement, degrees */
} fall_t;

/* sigma: noise on each axis of the T/2 samples, in levels */
static void run(int order, int dfe, double residual, double sigma, uint64_t seed, fall_t *r) {
  symbol_line_t line = {0};
  int good_run = 0, bad_run = 0, lms = 0, falls = 0, next_fall = FIRST_FALL, fell = -1;
  double complex quartic = 0;
  seed_random(seed, 4242, 0);
  eqm_reset(0);
  eqs_start(0, residual / 2);
  for (int k = 0; k < LINE_HISTORY; k++) draw_symbol(order, &line.symbol_re[k], &line.symbol_im[k]);
  for (int n = 0; falls < FALLS || fell >= 0; n++) {
    if (n % SLOT == 0) {
      if (n > 0) {
        int post = eqm_lock(0, ENTER, EXIT);
        if (post & 1) { good_run++; bad_run = 0; }
        else if (post & 2) { bad_run++; good_run = 0; }
        if (!lms && good_run >= 8) lms = 1;
        else if (lms && bad_run >= 4) { lms = 0; if (fell >= 0) r->dd_falls++; }
        if (fell < 0 && falls < FALLS && n >= next_fall && lms && eqm_lms_age(0) == 1023) {
          lms = 0;
          good_run = 0;
          fell = n;
          falls++;
          next_fall = n + FALL_SPACING;
        }
      }
      eqs_slot(0, 1);
      eqm_slot(0, order, dfe, lms ? EQM_LMS : EQM_CMA, 0, 0, 1, 1, EQM_GAIN(6, 7, 7, 13), EQM_GAIN(8, 10, 12, 19),
               EQM_GAIN(13, 13, 11, 20), 10);
    }
    if (n > 200000) break;
    double symbol_re, symbol_im;
    draw_symbol(order, &symbol_re, &symbol_im);
    line_push(&line, symbol_re, symbol_im);
    for (int half = 0; half < 2; half++) {
      line_sample(&line, half);
      int in_re = clamp16(lround(512 * (line.clean_re[LINE_MAIN] + sigma * gaussian())));
      int in_im = clamp16(lround(512 * (line.clean_im[LINE_MAIN] + sigma * gaussian())));
      int rot_re, rot_im, s_re, s_im, d_re, d_im, held, post_valid, post;
      eqs_rotate(0, in_re, in_im, &rot_re, &rot_im);
      int done = eqm_sample(0, 1, rot_re, rot_im, half == 0, 0, EQM_NO_RESTART, &s_re, &s_im, &d_re, &d_im, &held,
                            &post_valid, &post);
      if (post_valid) eqs_post(0, post);
      if (done && fell >= 0 && n >= fell + JUDGE_END - JUDGE) {
        double complex z = (s_re + I * s_im) / 512.0;
        quartic += z * z * z * z;
      }
    }
    if (fell >= 0 && (eqm_avg(0) >> 8) > r->peak) r->peak = eqm_avg(0) >> 8;
    if (fell >= 0 && n == fell + JUDGE_END) {
      int figure = eqm_avg(0) >> 8;
      double turn = fabs(carg(-quartic) / 4 * 180 / M_PI);
      r->falls++;
      r->stuck += figure > STUCK_FIGURE;
      if (figure > r->worst) r->worst = figure;
      if (turn > r->turn) r->turn = turn;
      quartic = 0;
      fell = -1;
    }
  }
}

int main(int argc, char **argv) {
  const char *label = argc > 1 ? argv[1] : "model";
  int seeds = argc > 2 ? atoi(argv[2]) : SEEDS;
  double mer = argc > 3 ? atof(argv[3]) : 0;
  static const double residuals[] = {0.002, 0.005, 0.01, 0.02};
  printf("%s: %s, %d falls a run from %d symbols on, %d seeds at each of the residuals 0.2, 0.5, 1 and 2%% Rs\n"
         "(sign by seed), linear and decision feedback; each fall judged over symbols %d to %d after it\n",
         label, mer > 0 ? "white noise at the given MER" : "clean channel", FALLS, FIRST_FALL, seeds, JUDGE_END - JUDGE, JUDGE_END);
  printf("%-8s %6s %8s %10s %11s %12s %10s\n", "order", "falls", "F>2048", "EQ_DD fall", "largest F", "largest turn",
         "peak F");
  for (int order = 0; order <= 4; order++) {
    fall_t r = {0, 0, 0, 0, 0, 0.0};
    double sigma = mer > 0 ? sqrt(order_energy[order] / 2 * pow(10, -mer / 10)) : 0;
    for (int dfe = 0; dfe < 2; dfe++)
      for (int k = 0; k < 4; k++)
        for (int seed = 1; seed <= seeds; seed++)
          run(order, dfe, residuals[k] * (seed & 1 ? 1 : -1), sigma, (uint64_t)seed * 53 + k * 7 + dfe, &r);
    printf("%-8s %6d %8d %10d %11d %12.1f %10d\n", order_names[order], r.falls, r.stuck, r.dd_falls, r.worst, r.turn,
           r.peak);
    fflush(stdout);
  }
  return 0;
}
