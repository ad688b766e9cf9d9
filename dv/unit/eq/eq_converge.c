#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eq_model.h"

#define CMA_SYMBOLS 20000
#define LMS_SYMBOLS 30000
#define FALLBACK_AT 30000 /* long profile: back to constant modulus here */
#define FALLBACK_SYMBOLS 2000
#define MEASURED 5000
#define LIMIT_DB (-40.0)
#define LONG_MER_DB 30.0 /* the note's echo figure, at 256-QAM with decision feedback */
#define LONG_DELAY 6 /* symbols behind the main path */
#define HISTORY 8
#define SEEDS 8 /* data sequences per case */

static const char *names[5] = {"16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM"};
static const int limit[5] = {3, 5, 7, 11, 15};
static const int corner[5] = {3, 3, 7, 7, 15};
static const double energy[5] = {10, 20, 42, 82, 170};

static void draw(int order, int *re, int *im) {
  do {
    *re = 2 * (rand() % (limit[order] + 1)) - limit[order];
    *im = 2 * (rand() % (limit[order] + 1)) - limit[order];
  } while (abs(*re) > corner[order] && abs(*im) > corner[order]);
}

/* Decision error power in dB of a level squared over the last symbols. The
   short profile is a 15% echo one symbol behind; the long one adds a -15 dB
   echo (phase 40 degrees) 6 symbols behind the main path. With loop set the
   phase loop runs at the reset gains with carrier_track set, as from PHASE
   on, so that it reaches its narrow gear, on a carrier with no offset. Its
   offload posts are not applied, since there is no derotator; with no
   offset they carry almost nothing. */
static double run(int order, int dfe, int long_echo, int loop, int seed, double *mer) {
  int re[HISTORY] = {0}, im[HISTORY] = {0}, next_re, next_im;
  double gain = long_echo ? pow(10.0, -15.0 / 20.0) : 0.0;
  double echo_re = gain * cos(40 * M_PI / 180), echo_im = gain * sin(40 * M_PI / 180);
  double power = 0.0;
  srand(seed);
  eqm_reset(0);
  draw(order, &next_re, &next_im);
  int total = CMA_SYMBOLS + LMS_SYMBOLS + (long_echo ? FALLBACK_SYMBOLS : 0);
  for (int n = 0; n < total; n++) {
    int mode = n < CMA_SYMBOLS ? 1 : 2;
    if (long_echo && n >= FALLBACK_AT && n < FALLBACK_AT + FALLBACK_SYMBOLS) mode = 1;
    int s_re, s_im, d_re, d_im, held, post_valid, post;
    for (int i = HISTORY - 1; i > 0; i--) {
      re[i] = re[i - 1];
      im[i] = im[i - 1];
    }
    re[0] = next_re;
    im[0] = next_im;
    draw(order, &next_re, &next_im);
    /* re[0] is the current symbol, re[1] the one before */
    double long_re = 512 * (echo_re * re[LONG_DELAY] - echo_im * im[LONG_DELAY]);
    double long_im = 512 * (echo_re * im[LONG_DELAY] + echo_im * re[LONG_DELAY]);
    double pair_re = re[LONG_DELAY] + re[LONG_DELAY - 1], pair_im = im[LONG_DELAY] + im[LONG_DELAY - 1];
    double mid_re = 300 * (echo_re * pair_re - echo_im * pair_im);
    double mid_im = 300 * (echo_re * pair_im + echo_im * pair_re);
    eqm_slot(0, order, dfe, mode, 0, 0, loop, loop, EQM_GAIN(6, 7, 7, 13), EQM_GAIN(8, 10, 12, 19),
             EQM_GAIN(13, 13, 11, 20), 10);
    eqm_sample(0, 1, (int)lround(512 * re[0] + 77 * re[1] - 30 * im[1] + long_re),
               (int)lround(512 * im[0] + 77 * im[1] + 30 * re[1] + long_im), 1, 0, EQM_NO_RESTART,
               &s_re, &s_im, &d_re, &d_im, &held, &post_valid, &post);
    if (n >= total - MEASURED) power += pow(d_re * 512.0 - s_re, 2) + pow(d_im * 512.0 - s_im, 2);
    eqm_sample(0, 1, (int)lround(300 * (re[0] + next_re) - 40 * re[1] + mid_re),
               (int)lround(300 * (im[0] + next_im) - 40 * im[1] + mid_im), 0, 0, EQM_NO_RESTART,
               &s_re, &s_im, &d_re, &d_im, &held, &post_valid, &post);
  }
  power /= MEASURED * 512.0 * 512.0;
  *mer = 10.0 * log10(energy[order] / power);
  return 10.0 * log10(power);
}

/* Every order in both modes over SEEDS data sequences. The short profile
   checks the error power of every sequence against LIMIT_DB, the long ones
   the MER of every sequence at 256-QAM with decision feedback against
   LONG_MER_DB. The linear mode has no figure on the long profile. */
static int run_all(int long_echo, int loop) {
  int failed = 0;
  for (int order = 0; order < 5; order++) {
    for (int dfe = 0; dfe < 2; dfe++) {
      double low = 1e9, high = -1e9, mer_low = 1e9, mer_high = -1e9;
      int misses = 0, checked = !long_echo || (order == 4 && dfe);
      for (int seed = 1; seed <= SEEDS; seed++) {
        double mer;
        double db = run(order, dfe, long_echo, loop, seed, &mer);
        low = db < low ? db : low;
        high = db > high ? db : high;
        mer_low = mer < mer_low ? mer : mer_low;
        mer_high = mer > mer_high ? mer : mer_high;
        misses += long_echo ? mer < LONG_MER_DB : db > LIMIT_DB;
      }
      printf("%-8s %s  error power %6.1f to %6.1f dB  MER %6.2f to %6.2f dB  %s\n", names[order], dfe ? "DFE" : "LE ",
             low, high, mer_low, mer_high, !checked ? "" : misses ? "FAIL" : "ok");
      if (checked && misses) {
        printf("         %d of %d sequences miss\n", misses, SEEDS);
        failed++;
      }
    }
  }
  return failed;
}

int main(int argc, char **argv) {
  int long_echo = argc > 1 && (strcmp(argv[1], "long") == 0 || strcmp(argv[1], "loop") == 0);
  int loop = argc > 1 && strcmp(argv[1], "loop") == 0;
  if (!long_echo)
    printf("short profile: 15%% echo one symbol behind, phase loop off, %d data sequences;\n"
           "error power at most %.0f dB of a level squared in every sequence\n",
           SEEDS, LIMIT_DB);
  else
    printf("long profile: adds a -15 dB echo 6 symbols behind, with a fallback to constant modulus in mid-run;\n"
           "phase loop %s, %d data sequences; MER at least %.0f dB at 256-QAM with decision feedback\n"
           "in every sequence, the linear mode and the other orders are given as measured\n",
           loop ? "closed at the reset gains, no carrier offset" : "off", SEEDS, LONG_MER_DB);
  int failed = run_all(long_echo, loop);
  if (failed) {
    printf("FAILED: %d settings\n", failed);
    return 1;
  }
  printf("PASSED\n");
  return 0;
}
