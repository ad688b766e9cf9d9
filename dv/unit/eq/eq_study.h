#ifndef EQ_STUDY_H
#define EQ_STUDY_H

#include <math.h>
#include <stdint.h>
#include <stdlib.h>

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
