#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "eq_model.h"

#define CMA_SYMBOLS 20000
#define LMS_SYMBOLS 30000
#define MEASURED 5000
#define LIMIT_DB (-40.0)

static const char *names[5] = {"16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM"};
static const int limit[5] = {3, 5, 7, 11, 15};
static const int corner[5] = {3, 3, 7, 7, 15};

static void draw(int order, int *re, int *im) {
  do {
    *re = 2 * (rand() % (limit[order] + 1)) - limit[order];
    *im = 2 * (rand() % (limit[order] + 1)) - limit[order];
  } while (abs(*re) > corner[order] && abs(*im) > corner[order]);
}

/* Decision error power in dB of a level squared, over the last symbols. */
static double run(int order, int dfe) {
  int prev_re = 0, prev_im = 0, cur_re = 0, cur_im = 0, next_re, next_im;
  double power = 0.0;
  srand(1);
  eqm_reset(0);
  draw(order, &next_re, &next_im);
  for (int n = 0; n < CMA_SYMBOLS + LMS_SYMBOLS; n++) {
    int mode = n < CMA_SYMBOLS ? 1 : 2;
    int s_re, s_im, d_re, d_im, perr;
    prev_re = cur_re;
    prev_im = cur_im;
    cur_re = next_re;
    cur_im = next_im;
    draw(order, &next_re, &next_im);
    eqm_slot(0, order, dfe, mode, 0, 0);
    eqm_sample(0, 512 * cur_re + 77 * prev_re - 30 * prev_im, 512 * cur_im + 77 * prev_im + 30 * prev_re, 1, &s_re,
               &s_im, &d_re, &d_im, &perr);
    if (n >= CMA_SYMBOLS + LMS_SYMBOLS - MEASURED)
      power += pow(d_re * 512.0 - s_re, 2) + pow(d_im * 512.0 - s_im, 2);
    eqm_sample(0, 300 * (cur_re + next_re) - 40 * prev_re, 300 * (cur_im + next_im) - 40 * prev_im, 0, &s_re, &s_im,
               &d_re, &d_im, &perr);
  }
  return 10.0 * log10(power / MEASURED / (512.0 * 512.0));
}

int main(void) {
  int failed = 0;
  for (int order = 0; order < 5; order++) {
    for (int dfe = 0; dfe < 2; dfe++) {
      double db = run(order, dfe);
      int pass = db <= LIMIT_DB;
      printf("%-8s %s  error power %6.1f dB  %s\n", names[order], dfe ? "DFE" : "LE ", db,
             pass ? "ok" : "FAIL");
      failed += !pass;
    }
  }
  if (failed) {
    printf("FAILED: %d settings above %.0f dB\n", failed, LIMIT_DB);
    return 1;
  }
  printf("PASSED\n");
  return 0;
}
