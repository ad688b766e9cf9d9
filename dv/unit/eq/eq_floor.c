#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "eq_model.h"

#define SYMBOLS 60000
#define SETTLE 10000
#define EVERY 5000

static const char *names[5] = {"16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM"};
static const int limit[5] = {3, 5, 7, 11, 15};
static const int corner[5] = {3, 3, 7, 7, 15};
static const double weight[5] = {2, 2, 2, 1.5, 1}; /* of the lock figure, by order */

static void draw(int order, int *re, int *im) {
  do {
    *re = 2 * (rand() % (limit[order] + 1)) - limit[order];
    *im = 2 * (rand() % (limit[order] + 1)) - limit[order];
  } while (abs(*re) > corner[order] && abs(*im) > corner[order]);
}

static double gaussian(void) {
  double u = (rand() + 1.0) / (RAND_MAX + 2.0), v = rand() / (RAND_MAX + 1.0);
  return sqrt(-2 * log(u)) * cos(2 * M_PI * v);
}

/* Lock figure sampled every EVERY symbols after SETTLE, on the echo channel
   of eq_converge with a rotation in radians per symbol and Gaussian noise in
   LSBs per axis. Constant modulus until symbol lms_at, LMS after. */
static void run(int order, double rotation, double sigma, int lms_at, int *low, int *high) {
  int prev_re = 0, prev_im = 0, cur_re = 0, cur_im = 0, next_re, next_im;
  srand(1);
  eqm_reset(0);
  draw(order, &next_re, &next_im);
  *low = 1 << 30;
  *high = 0;
  for (int n = 0; n < SYMBOLS; n++) {
    int s_re, s_im, d_re, d_im, held, post_valid, post;
    prev_re = cur_re;
    prev_im = cur_im;
    cur_re = next_re;
    cur_im = next_im;
    draw(order, &next_re, &next_im);
    double c = cos(rotation * n), s = sin(rotation * n);
    double ar = 512 * cur_re + 77 * prev_re - 30 * prev_im, ai = 512 * cur_im + 77 * prev_im + 30 * prev_re;
    double br = 300 * (cur_re + next_re) - 40 * prev_re, bi = 300 * (cur_im + next_im) - 40 * prev_im;
    eqm_slot(0, order, 0, n < lms_at ? 1 : 2, 0, 0, 0, 0, 0, 0, 0, 0);
    eqm_sample(0, 1, (int)lround(ar * c - ai * s + sigma * gaussian()),
               (int)lround(ar * s + ai * c + sigma * gaussian()), 1, 0, EQM_NO_RESTART,
               &s_re, &s_im, &d_re, &d_im, &held, &post_valid, &post);
    eqm_sample(0, 1, (int)lround(br * c - bi * s + sigma * gaussian()),
               (int)lround(br * s + bi * c + sigma * gaussian()), 0, 0, EQM_NO_RESTART,
               &s_re, &s_im, &d_re, &d_im, &held, &post_valid, &post);
    if (n == lms_at) printf("  switch to LMS at a figure of %d\n", eqm_avg(0) >> 8);
    if (n >= SETTLE && n % EVERY == 0) {
      int figure = eqm_avg(0) >> 8;
      if (figure < *low) *low = figure;
      if (figure > *high) *high = figure;
    }
  }
}

int main(void) {
  static const double rotations[3] = {3e-4, 1e-3, 1e-2};
  printf("weighted lock figure in constant modulus, lowest to highest after %d symbols\n", SETTLE);
  printf("%-8s %15s %15s\n", "order", "locked", "rotating");
  for (int order = 0; order < 5; order++) {
    int low, high, rot_low = 1 << 30, rot_high = 0;
    run(order, 0, 0, SYMBOLS, &low, &high);
    for (int r = 0; r < 3; r++) {
      int a, b;
      run(order, rotations[r], 0, SYMBOLS, &a, &b);
      rot_low = a < rot_low ? a : rot_low;
      rot_high = b > rot_high ? b : rot_high;
    }
    printf("%-8s %7.0f %7.0f %7.0f %7.0f\n", names[order], weight[order] * low, weight[order] * high,
           weight[order] * rot_low, weight[order] * rot_high);
  }
  /* Noise of E|a|^2 x 512^2 / (Es/N0) / 2 per axis, at the Es/N0 of a
     symbol error rate of 10^-3 */
  static const double energy[5] = {10, 20, 42, 82, 170}, es_n0_db[5] = {17.6, 20.7, 24.0, 26.9, 30.1};
  int low, high;
  printf("locked, at the Es/N0 of a symbol error rate of 10^-3\n");
  for (int order = 0; order < 5; order++) {
    run(order, 0, sqrt(energy[order] * 512 * 512 / pow(10, es_n0_db[order] / 10) / 2), SYMBOLS, &low, &high);
    printf("%-8s %4.1f dB %7.0f %7.0f\n", names[order], es_n0_db[order], weight[order] * low, weight[order] * high);
  }
  printf("256-QAM at Es/N0 26 dB, LMS from symbol 30,000\n");
  run(4, 0, sqrt(170.0 * 512 * 512 / pow(10, 2.6) / 2), 30000, &low, &high);
  printf("  last figure %d\n", high > 0 ? eqm_avg(0) >> 8 : 0);
  return 0;
}
