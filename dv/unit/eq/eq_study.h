#ifndef EQ_STUDY_H
#define EQ_STUDY_H

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

/* MODEL AND CARRIER */

/* study entries of eq_model.c and eq_source.c that eq_model.h leaves out */
int eqm_lock(int ch, int enter, int exit_threshold);
int eqm_tap(int ch, int k, int part);
void eqs_start(int ch, double offset);
void eqs_rotate(int ch, int re, int im, int *out_re, int *out_im);
void eqs_post(int ch, int foff);
void eqs_slot(int ch, int apply);

/* RANDOM SOURCE */

/* One xorshift state for the whole program, since every study includes
   this header from a single source file. */
static uint64_t random_state;

static inline double uniform(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return ((random_state >> 11) + 0.5) / 9007199254740992.0;
}

/* discard: draws thrown away after the seed */
static inline void seed_random(uint64_t seed, uint64_t offset, int discard) {
  random_state = seed * 0x9E3779B97F4A7C15ull + offset;
  for (int i = 0; i < discard; i++) uniform();
}

static inline double gaussian(void) {
  double radius = uniform();
  double angle = uniform();
  return sqrt(-2 * log(radius)) * cos(2 * M_PI * angle);
}

/* ORDERS */

/* 16- to 256-QAM by the order code. The energy is the mean symbol power in
   levels squared, 2 (M - 1) / 3 at the square orders. */
static const char *const order_names[5] = {"16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM"};
static const int order_levels[5] = {3, 5, 7, 11, 15}; /* largest level */
static const int order_corner[5] = {3, 3, 7, 7, 15};  /* largest level on both axes at once */
static const double order_energy[5] = {10, 20, 42, 82, 170};

/* SYMBOLS */

/* odd level from -levels to levels */
static inline int draw_level(int levels) { return 2 * (int)(uniform() * (levels + 1)) - levels; }

/* The cross orders redraw a point that lies outside the corner on both axes. */
static inline void draw_symbol(int order, double *re, double *im) {
  int a, b;
  do {
    a = draw_level(order_levels[order]);
    b = draw_level(order_levels[order]);
  } while (abs(a) > order_corner[order] && abs(b) > order_corner[order]);
  *re = a;
  *im = b;
}

static inline int clamp16(long v) { return v > 32767 ? 32767 : (v < -32768 ? -32768 : (int)v); }

/* SYMBOL LINE */

/* Symbols and the clean T/2 stream of a channel without shaping filters.
   The two samples of a step are made for the symbol LINE_SYMBOL places back
   and leave the clean stream LINE_MAIN samples back, so that the
   half-symbol sample and a pre-echo see the symbols that follow. */
#define LINE_HISTORY 64
#define LINE_SYMBOL 8
#define LINE_MAIN 8

typedef struct {
  double symbol_re[LINE_HISTORY], symbol_im[LINE_HISTORY];
  double clean_re[2 * LINE_HISTORY], clean_im[2 * LINE_HISTORY];
} symbol_line_t;

/* echoes in T/2 samples from the main path */
typedef struct {
  int count;
  int delay[4];
  double re[4], im[4];
} echo_profile_t;

static inline void line_push(symbol_line_t *line, double re, double im) {
  memmove(&line->symbol_re[1], &line->symbol_re[0], sizeof(double) * (LINE_HISTORY - 1));
  memmove(&line->symbol_im[1], &line->symbol_im[0], sizeof(double) * (LINE_HISTORY - 1));
  line->symbol_re[0] = re;
  line->symbol_im[0] = im;
}

/* on time for half 0, else half a symbol later */
static inline void line_sample(symbol_line_t *line, int half) {
  const int c = LINE_SYMBOL;
  const double *sym_re = line->symbol_re, *sym_im = line->symbol_im;
  double re, im;
  if (half == 0) {
    re = sym_re[c];
    im = sym_im[c];
  } else {
    re = 0.6 * (sym_re[c] + sym_re[c - 1]) - 0.1 * (sym_re[c + 1] + sym_re[c - 2]);
    im = 0.6 * (sym_im[c] + sym_im[c - 1]) - 0.1 * (sym_im[c + 1] + sym_im[c - 2]);
  }
  memmove(&line->clean_re[1], &line->clean_re[0], sizeof(double) * (2 * LINE_HISTORY - 1));
  memmove(&line->clean_im[1], &line->clean_im[0], sizeof(double) * (2 * LINE_HISTORY - 1));
  line->clean_re[0] = re;
  line->clean_im[0] = im;
}

static inline void line_echo(const symbol_line_t *line, const echo_profile_t *profile, double *re, double *im) {
  const int base = LINE_MAIN;
  double yr = line->clean_re[base], yi = line->clean_im[base];
  for (int e = 0; e < profile->count; e++) {
    int k = base + profile->delay[e];
    yr += profile->re[e] * line->clean_re[k] - profile->im[e] * line->clean_im[k];
    yi += profile->re[e] * line->clean_im[k] + profile->im[e] * line->clean_re[k];
  }
  *re = yr;
  *im = yi;
}

/* FILTERS */

/* square-root raised cosine at two samples per symbol, unit energy */
static inline void srrc(double *h, int taps, double rolloff) {
  double energy = 0;
  for (int k = 0; k < taps; k++) {
    double t = (k - (taps - 1) / 2) / 2.0, v;
    if (t == 0)
      v = 1 - rolloff + 4 * rolloff / M_PI;
    else if (fabs(fabs(t) - 1 / (4 * rolloff)) < 1e-9)
      v = rolloff / sqrt(2) *
          ((1 + 2 / M_PI) * sin(M_PI / (4 * rolloff)) + (1 - 2 / M_PI) * cos(M_PI / (4 * rolloff)));
    else
      v = (sin(M_PI * t * (1 - rolloff)) + 4 * rolloff * t * cos(M_PI * t * (1 + rolloff))) /
          (M_PI * t * (1 - 16 * rolloff * rolloff * t * t));
    h[k] = v;
    energy += v * v;
  }
  for (int k = 0; k < taps; k++) h[k] /= sqrt(energy);
}

#endif
