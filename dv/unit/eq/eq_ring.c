#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eq_ring_table.h"
#include "eq_study.h"

/* Decision-free carrier statistics of the equalizer before LMS, plain fourth
   power against the ring-weighted one, on the detector arithmetic of the
   equalizer note. Part one gives the mean-to-spread ratio and the slopes per
   order over residual interference and scale; part two closes the phase loop
   with its gears and the frequency term on a symbol-level channel and counts
   the acquisitions over seeds. */

#define ORDERS 5
#define MAX_BINS 16
#define STAT_SYMBOLS 200000
#define SEEDS 16

/* present detector: input shift, order scaling a, gear slowing j_w and j_n */
static const int old_shift[ORDERS] = {5, 5, 6, 7, 7};
static const int old_scale[ORDERS] = {0, 1, 0, 4, 0};
static const int old_wide_slow[ORDERS] = {0, 0, 0, 2, 0};
static const int old_narrow_slow[ORDERS] = {0, 0, 0, 3, 0};

/* ring detector: input shift and order scaling */
static const int ring_shift[ORDERS] = {5, 5, 6, 6, 7};
static const int ring_product[ORDERS] = {6, 7, 6, 7, 6};
static int ring_wide_slow[ORDERS] = {0, 1, 0, 1, 0};
static int ring_narrow_slow[ORDERS] = {0, 2, 0, 2, 0};
static int ring_freq_shift[ORDERS] = {12, 17, 12, 16, 12};

/* ------------------------------------------------------------ arithmetic */
static int64_t asr(int64_t v, int n) { return v >= 0 ? (v >> n) : -((-v + ((int64_t)1 << n) - 1) >> n); }
static int64_t sat8(int64_t v) { return v > 127 ? 127 : (v < -127 ? -127 : v); }
static int64_t clamp(int64_t v, int64_t lo, int64_t hi) { return v > hi ? hi : (v < lo ? lo : v); }

typedef struct {
  int bins;
  int threshold[MAX_BINS]; /* bin b holds 128 r2 >= threshold[b - 1] x M */
  int mantissa[MAX_BINS];
  int shift[MAX_BINS];
} table_t;

typedef struct {
  int64_t err, lock, q2; /* loop error, lock input, |q|^2 */
  int64_t quad_re, quad_im;
} detect_t;

/* Fourth power of the slicer input on 8 bits, as in the note. */
static void fourth(int64_t zre, int64_t zim, int shift, int product, int64_t *u, int64_t *v, int64_t *q2) {
  int64_t qr = sat8(asr(zre + (1 << (shift - 1)), shift));
  int64_t qi = sat8(asr(zim + (1 << (shift - 1)), shift));
  *u = sat8(asr(qr * qr - qi * qi, product));
  *v = sat8(asr(qr * qi, product));
  *q2 = qr * qr + qi * qi;
}

static int bin_of(const table_t *t, int64_t q2, int64_t mean) {
  int b = 0;
  while (b < t->bins - 1 && 128 * q2 >= (int64_t)t->threshold[b] * mean) b++;
  return b;
}

/* Present detector: 32-QAM takes the (+-3, +-3) window, no frequency term at
   the cross orders. */
static detect_t detect_old(int order, int64_t zre, int64_t zim) {
  detect_t d = {0};
  int64_t u, v, q2;
  fourth(zre, zim, old_shift[order], 6, &u, &v, &q2);
  int64_t modulus = zre * zre + zim * zim;
  int take = order != 1 || (modulus >= ((int64_t)14 << 18) && modulus <= ((int64_t)22 << 18));
  if (take) {
    d.err = -(u * v) << old_scale[order];
    d.lock = (4 * v * v - u * u) << old_scale[order];
  }
  if (order != 1 && order != 3) {
    d.quad_re = sat8(asr(u * u - 4 * v * v + 128, 8));
    d.quad_im = sat8(asr(4 * u * v + 128, 8));
  }
  d.q2 = q2;
  return d;
}

/* Ring-weighted detector: the fourth power times the weight of its bin, read
   against the mean |q|^2. The weighted fourth power to 8 bits drives the
   frequency term. */
#define WEIGHT_POINT 8
#define RING_QUAD_SHIFT 6
static detect_t detect_ring(int order, const table_t *t, int64_t zre, int64_t zim, int64_t mean) {
  detect_t d = {0};
  int64_t u, v, q2;
  fourth(zre, zim, ring_shift[order], ring_product[order], &u, &v, &q2);
  int b = bin_of(t, q2, mean);
  int64_t m = t->mantissa[b] * ((int64_t)1 << WEIGHT_POINT);
  int s = t->shift[b];
  int64_t err = asr(-(u * v) * m, s);
  int64_t lock = asr((4 * v * v - u * u) * m, s);
  d.err = clamp(err, -(1 << 19), (1 << 19) - 1);
  d.lock = clamp(lock, -(1 << 19), (1 << 19) - 1);
  d.quad_re = sat8(asr(-d.lock + (1 << (RING_QUAD_SHIFT - 1)), RING_QUAD_SHIFT));
  d.quad_im = sat8(asr(-4 * d.err + (1 << (RING_QUAD_SHIFT - 1)), RING_QUAD_SHIFT));
  d.q2 = q2;
  return d;
}

/* Slicer input of a symbol: the point on the nominal scale times a scale
   error, turned by theta, plus complex Gaussian interference at a power
   ratio to the constellation. */
static void channel(int order, double theta, double interference_db, double scale_db, int *sre, int *sim,
                    int64_t *zre, int64_t *zim) {
  double symbol_re, symbol_im;
  draw_symbol(order, &symbol_re, &symbol_im);
  *sre = (int)symbol_re;
  *sim = (int)symbol_im;
  double a = 512 * pow(10, scale_db / 20);
  double sigma = 512 * sqrt(order_energy[order] / 2 * pow(10, interference_db / 10));
  double c = cos(theta), s = sin(theta);
  double re = a * (*sre * c - *sim * s) + sigma * gaussian();
  double im = a * (*sre * s + *sim * c) + sigma * gaussian();
  *zre = (int64_t)clamp(lround(re), -32768, 32767);
  *zim = (int64_t)clamp(lround(im), -32768, 32767);
}

/* ------------------------------------------------------- weight generator */
/* The same rule as the generator of dh_eq_ring_pkg: bins at the mid-points
   of the rings in |s|^2 / E|s|^2, each weight the mean of -Re(q^4) over the
   mean of |q^4|^2 in the bin, at the stated interference, scaled so that the
   mean lock input at that interference is TARGET, then rounded to a mantissa
   of 1 to 7 and a right shift. */
#define TARGET 1100.0

static int rings(int order, double *ring) {
  int count = 0;
  for (int a = 1; a <= order_levels[order]; a += 2)
    for (int b = 1; b <= order_levels[order]; b += 2) {
      if (a > order_corner[order] && b > order_corner[order]) continue;
      double r = (a * a + b * b) / order_energy[order];
      int known = 0;
      for (int i = 0; i < count; i++) known |= fabs(ring[i] - r) < 1e-9;
      if (!known) ring[count++] = r;
    }
  for (int i = 0; i < count; i++)
    for (int j = i + 1; j < count; j++)
      if (ring[j] < ring[i]) {
        double x = ring[i];
        ring[i] = ring[j];
        ring[j] = x;
      }
  return count;
}

static void quantize_weight(double w, int *mantissa, int *shift) {
  if (fabs(w) < 1.0 / 65536) {
    *mantissa = 0;
    *shift = 0;
    return;
  }
  int s = 0;
  double m = fabs(w) / (1 << WEIGHT_POINT);
  /* largest shift that keeps the mantissa at most 7 */
  while (s < 31 && m * 2 <= 7.5) {
    m *= 2;
    s++;
  }
  int mi = (int)lround(m);
  if (mi > 7) mi = 7;
  if (mi == 0) mi = 1;
  *mantissa = w < 0 ? -mi : mi;
  *shift = s;
}

static void make_table(int order, double interference_db, table_t *t) {
  double ring[64];
  int count = rings(order, ring);
  t->bins = count > MAX_BINS ? MAX_BINS : count;
  for (int b = 0; b + 1 < t->bins; b++) t->threshold[b] = (int)lround(64 * (ring[b] + ring[b + 1]));
  double mean_k[MAX_BINS] = {0}, power[MAX_BINS] = {0};
  long hits[MAX_BINS] = {0};
  seed_random(7, 1, 0);
  int shift = ring_shift[order];
  double scale = 1 << (2 * (9 - shift));
  int64_t mean = (int64_t)lround(order_energy[order] * scale);
  for (int n = 0; n < STAT_SYMBOLS; n++) {
    int sre, sim;
    int64_t zre, zim, u, v, q2;
    channel(order, 0, interference_db, 0, &sre, &sim, &zre, &zim);
    fourth(zre, zim, shift, ring_product[order], &u, &v, &q2);
    int b = bin_of(t, q2, mean);
    double k = (double)(4 * v * v - u * u), e = (double)(-4 * u * v);
    mean_k[b] += k;
    power[b] += k * k + e * e;
    hits[b]++;
  }
  double w[MAX_BINS], total = 0;
  for (int b = 0; b < t->bins; b++) {
    w[b] = hits[b] && power[b] > 0 ? mean_k[b] / power[b] : 0;
    total += w[b] * mean_k[b];
  }
  total /= STAT_SYMBOLS;
  for (int b = 0; b < t->bins; b++) quantize_weight(w[b] * TARGET / total, &t->mantissa[b], &t->shift[b]);
}

static void committed_table(int order, table_t *t) {
  memset(t, 0, sizeof(*t));
  if (order == 1 || order == 3) {
    int k = order == 1 ? 0 : 1;
    t->bins = ring_bins[k];
    for (int b = 0; b < t->bins; b++) {
      if (b + 1 < t->bins) t->threshold[b] = ring_threshold[k][b];
      t->mantissa[b] = ring_mantissa[k][b];
      t->shift[b] = ring_shift_table[k][b];
    }
  }
}

/* ----------------------------------------------------------- statistics */
typedef struct {
  double ratio; /* mean over spread of the complex weighted fourth power */
  double slope; /* of the loop error, per radian */
  double lock;  /* mean lock input */
  double fslope, fspread; /* frequency term at 1% Rs */
} stats_t;

static stats_t measure(int order, int ring, const table_t *t, double interference_db, double scale_db,
                       int mean_follows) {
  stats_t out;
  double sk = 0, skk = 0, se = 0, see = 0, sp = 0, sm = 0, sg = 0, sgg = 0;
  int shift = ring ? ring_shift[order] : old_shift[order];
  double nominal = order_energy[order] * (1 << (2 * (9 - shift)));
  int64_t mean = (int64_t)lround(nominal * (mean_follows ? pow(10, scale_db / 10) : 1));
  const double angle = 2 * M_PI / 180;
  int64_t last_re = 0, last_im = 0;
  seed_random(11, 1, 0);
  for (int n = 0; n < STAT_SYMBOLS; n++) {
    int sre, sim;
    int64_t zre, zim;
    channel(order, 0, interference_db, scale_db, &sre, &sim, &zre, &zim);
    detect_t d = ring ? detect_ring(order, t, zre, zim, mean) : detect_old(order, zre, zim);
    sk += d.lock;
    skk += (double)d.lock * d.lock;
    se += d.err;
    see += (double)d.err * d.err;
    channel(order, angle, interference_db, scale_db, &sre, &sim, &zre, &zim);
    detect_t p = ring ? detect_ring(order, t, zre, zim, mean) : detect_old(order, zre, zim);
    channel(order, -angle, interference_db, scale_db, &sre, &sim, &zre, &zim);
    detect_t m = ring ? detect_ring(order, t, zre, zim, mean) : detect_old(order, zre, zim);
    sp += p.err;
    sm += m.err;
    /* frequency term at a residual of 1% Rs */
    channel(order, 2 * M_PI * 0.01 * n, interference_db, scale_db, &sre, &sim, &zre, &zim);
    detect_t f = ring ? detect_ring(order, t, zre, zim, mean) : detect_old(order, zre, zim);
    double g = (double)(f.quad_im * last_re - f.quad_re * last_im);
    last_re = f.quad_re;
    last_im = f.quad_im;
    sg += g;
    sgg += g * g;
  }
  double n = STAT_SYMBOLS;
  double mk = sk / n, vk = skk / n - mk * mk, me = se / n, ve = see / n - me * me;
  out.lock = mk;
  out.ratio = mk / sqrt((vk + 16 * ve) / 2);
  out.slope = (sp - sm) / n / (2 * angle);
  out.fslope = sg / n / 0.01;
  out.fspread = sqrt(sgg / n - (sg / n) * (sg / n));
  return out;
}

/* ------------------------------------------------------------- loop runs */
/* The phase loop of the note at the reset gains on a symbol-level channel:
   update of symbol n reaches the rotation of symbol n + 3, gears on the lock
   figure, the frequency term in the wide gear. A run succeeds when the loop
   stays in the narrow gear with its frequency within 0.05% Rs of the
   residual over the last 2,000 symbols, and the rms phase error of the
   rotation, from the nearest multiple of 90 degrees, is below 3 degrees. */
typedef struct {
  int kp_m, kp_s, ki_m, ki_s;
} gain_t;

static const gain_t wide_gain = {6, 7, 7, 13}, narrow_gain = {8, 10, 12, 19};

typedef struct {
  int ring;           /* 0 present detector, 1 ring weighted */
  int wide_slow, narrow_slow;
  int freq_shift;     /* frequency term gain 8 / 2^shift, 0 for none */
  int64_t freq_limit;
  int enter, exit;    /* gear thresholds, times 2^10 */
} loop_cfg;

static int run_loop(int order, const loop_cfg *cfg, const table_t *t, double residual, double interference_db,
                    int symbols, uint64_t seed, int *narrow_at) {
  uint32_t theta = 0;
  int64_t freq = 0, figure = 0, quad_re = 0, quad_im = 0;
  int narrow = 0, index[4] = {0}, good = 0;
  double square = 0;
  int shift = cfg->ring ? ring_shift[order] : old_shift[order];
  int64_t mean = (int64_t)lround(order_energy[order] * (1 << (2 * (9 - shift))));
  seed_random(seed, 1, 0);
  double phase0 = uniform();
  *narrow_at = -1;
  for (int n = 0; n < symbols; n++) {
    int rot = index[(n + 1) & 3];
    double carrier = 2 * M_PI * (phase0 + residual * n - rot / 1024.0);
    int sre, sim;
    int64_t zre, zim;
    channel(order, carrier, interference_db, 0, &sre, &sim, &zre, &zim);
    detect_t d = cfg->ring ? detect_ring(order, t, zre, zim, mean) : detect_old(order, zre, zim);
    gain_t g = narrow ? narrow_gain : wide_gain;
    int j = narrow ? cfg->narrow_slow : cfg->wide_slow;
    int64_t dp = asr(d.err * g.kp_m * ((int64_t)1 << 20), g.kp_s + j);
    int64_t di = clamp(asr(d.err * g.ki_m * ((int64_t)1 << 20), g.ki_s + 2 * j), -(1 << 28), 1 << 28);
    int64_t df = 0;
    if (cfg->freq_shift && !narrow) {
      int64_t ferr = d.quad_im * quad_re - d.quad_re * quad_im;
      df = clamp(asr(ferr * 8 * ((int64_t)1 << 20), cfg->freq_shift), -(1 << 28), 1 << 28);
    }
    quad_re = d.quad_re;
    quad_im = d.quad_im;
    freq = clamp(freq + di + df, -cfg->freq_limit, cfg->freq_limit);
    theta = (uint32_t)((uint64_t)theta + (uint64_t)dp + (uint64_t)(2 * freq));
    figure = figure - asr(figure, 10) + d.lock;
    if (figure >= ((int64_t)cfg->enter << 10) && !narrow) {
      narrow = 1;
      if (*narrow_at < 0) *narrow_at = n;
    } else if (figure < ((int64_t)cfg->exit << 10) && narrow) {
      narrow = 0;
    }
    index[n & 3] = (int)((((uint64_t)theta + (1u << 21)) >> 22) & 1023);
    /* the rotator removes 2 f per symbol; the residual is in cycles per symbol */
    double f_err = residual - ldexp((double)freq, -31);
    double e = fmod(phase0 + residual * n - rot / 1024.0, 0.25);
    if (e < 0) e += 0.25;
    if (e > 0.125) e -= 0.25;
    if (n >= symbols - 2000) {
      good += narrow && fabs(f_err) < 0.0005;
      square += e * e;
    }
  }
  return good == 2000 && sqrt(square / 2000) < 3.0 / 360;
}

/* ------------------------------------------------------------ bandwidths */
/* Loop noise bandwidth B_L T of the linear model (update of symbol n reaches
   the rotation of symbol n + 3) and the damping g1 / (2 sqrt(g2)), for a
   detector slope in E per radian. */
static void loop_figures(double slope, gain_t g, int j, double *bandwidth, double *damping) {
  double kp = g.kp_m * pow(2, 20 - g.kp_s - j), ki = g.ki_m * pow(2, 20 - g.ki_s - 2 * j);
  double g1 = kp * 2 * M_PI * slope / 4294967296.0, g2 = ki * 4 * M_PI * slope / 4294967296.0;
  double sum = 0, dc = 0;
  const int steps = 200000;
  for (int i = 0; i <= steps; i++) {
    double w = M_PI * (i + 0.5) / (steps + 1);
    double complex_re, complex_im;
    /* C(z) = (g1 + g2 / (1 - z^-1)) / (1 - z^-1), H = z^-3 C / (1 + z^-3 C) */
    double cr = 1 - cos(w), ci = sin(w); /* 1 - z^-1 with z^-1 = e^-jw */
    double den = cr * cr + ci * ci;
    double ir = cr / den, ii = -ci / den; /* 1 / (1 - z^-1) */
    double ar = g1 + g2 * ir, ai = g2 * ii;
    double lr = ar * ir - ai * ii, li = ar * ii + ai * ir; /* C */
    double dr = cos(3 * w), di = -sin(3 * w);
    complex_re = lr * dr - li * di;
    complex_im = lr * di + li * dr; /* z^-3 C */
    double nr = 1 + complex_re, ni = complex_im;
    double h2 = (complex_re * complex_re + complex_im * complex_im) / (nr * nr + ni * ni);
    sum += h2;
    if (i == 0) dc = h2;
  }
  (void)dc;
  *bandwidth = sum / (steps + 1) / 2;
  *damping = g1 / (2 * sqrt(g2));
}

static void part_bandwidths(void) {
  printf("\nGear bandwidths B_L T and damping at the reset gains, for the E slope per radian\n"
         "measured at -20 dB (stated worst case) and clean\n");
  printf("%-8s %-10s %9s %8s %8s %8s %8s\n", "order", "detector", "slope", "wide", "zeta", "narrow", "zeta");
  static const double levels[2] = {-20, -100};
  for (int o = 0; o < ORDERS; o++)
    for (int i = 0; i < 2; i++) {
      table_t t;
      committed_table(o, &t);
      int cross = o == 1 || o == 3;
      stats_t st = measure(o, cross, &t, levels[i], 0, 1);
      double bw, zw, bn, zn;
      loop_figures(st.slope, wide_gain, cross ? ring_wide_slow[o] : 0, &bw, &zw);
      loop_figures(st.slope, narrow_gain, cross ? ring_narrow_slow[o] : 0, &bn, &zn);
      printf("%-8s %-10s %9.1f %8.4f %8.2f %8.4f %8.2f   %s\n", order_names[o], cross ? "ring" : "plain", st.slope, bw, zw,
             bn, zn, levels[i] < -50 ? "clean" : "-20 dB");
    }
  printf("\nFrequency term at the reset gain 8 / 2^(12 + j_f): time constant 2^(19 + j_f) / slope symbols\n");
  for (int o = 0; o < ORDERS; o++) {
    table_t t;
    committed_table(o, &t);
    int cross = o == 1 || o == 3;
    for (int i = 0; i < 2; i++) {
      stats_t st = measure(o, cross, &t, levels[i], 0, 1);
      double tau = pow(2, 19 + (cross ? ring_freq_shift[o] - 12 : 0)) / st.fslope;
      printf("%-8s %-6s G slope %9.1f, spread %9.1f, time constant %8.0f symbols, B_L T %.6f\n", order_names[o],
             levels[i] < -50 ? "clean" : "-20 dB", st.fslope, st.fspread, tau, 1 / (4 * tau));
    }
  }
}

/* ------------------------------------------------------------------ main */
static void part_statistics(void) {
  static const double levels[] = {-100, -35, -30, -25, -20, -15};
  static const double scales[] = {-1, -0.5, -0.25, 0.25, 0.5, 1};
  printf("\nMean-to-spread ratio per symbol (lock input mean over the spread of the complex\n"
         "weighted fourth power), %d symbols a point; interference in dB to the constellation\n",
         STAT_SYMBOLS);
  printf("%-8s %-22s %7s %7s %7s %7s %7s %7s\n", "order", "detector", "clean", "-35", "-30", "-25", "-20",
         "-15");
  for (int o = 0; o < ORDERS; o++) {
    table_t t20, t_clean;
    make_table(o, -20, &t20);
    make_table(o, -100, &t_clean);
    const char *label[3] = {"plain (present)", "ring, table at -20 dB", "ring, table clean"};
    for (int k = 0; k < 3; k++) {
      printf("%-8s %-22s", order_names[o], label[k]);
      for (int i = 0; i < 6; i++) {
        stats_t s = measure(o, k != 0, k == 2 ? &t_clean : &t20, levels[i], 0, 1);
        printf(" %7.3f", s.ratio);
      }
      printf("\n");
    }
  }
  printf("\nScale error in dB at -20 dB (-15 dB at the square orders), ring table at -20 dB;\n"
         "'measured' reads |q|^2 against the mean that follows the scale, 'fixed' against the nominal\n");
  printf("%-8s %-10s %7s %7s %7s %7s %7s %7s  plain\n", "order", "bins", "-1", "-0.5", "-0.25", "+0.25", "+0.5",
         "+1");
  for (int o = 0; o < ORDERS; o++) {
    table_t t20;
    make_table(o, -20, &t20);
    double level = (o == 1 || o == 3) ? -20 : -15;
    for (int follows = 1; follows >= 0; follows--) {
      printf("%-8s %-10s", order_names[o], follows ? "measured" : "fixed");
      for (int i = 0; i < 6; i++) printf(" %7.3f", measure(o, 1, &t20, level, scales[i], follows).ratio);
      printf("  %5.3f\n", measure(o, 0, &t20, level, 0, 1).ratio);
    }
  }
  printf("\nSlopes at the stated interference (E per radian, lock input mean, frequency term G\n"
         "per cycle per symbol at 1%% Rs and its spread per symbol)\n");
  printf("%-8s %-22s %6s %9s %9s %11s %11s\n", "order", "detector", "dB", "E slope", "lock", "G slope",
         "G spread");
  for (int o = 0; o < ORDERS; o++) {
    static const double at[] = {-100, -20};
    for (int i = 0; i < 2; i++) {
      table_t t;
      committed_table(o, &t);
      stats_t p = measure(o, 0, &t, at[i], 0, 1);
      printf("%-8s %-22s %6.0f %9.1f %9.1f %11.1f %11.1f\n", order_names[o], "plain (present)", at[i], p.slope, p.lock,
             p.fslope, p.fspread);
      if (o == 1 || o == 3) {
        stats_t r = measure(o, 1, &t, at[i], 0, 1);
        printf("%-8s %-22s %6.0f %9.1f %9.1f %11.1f %11.1f\n", order_names[o], "ring (committed)", at[i], r.slope, r.lock,
               r.fslope, r.fspread);
      }
    }
  }
}

static void part_table_check(void) {
  printf("\nCommitted table against the generator rule at -20 dB\n");
  int bad = 0;
  for (int o = 1; o <= 3; o += 2) {
    table_t t, c;
    make_table(o, -20, &t);
    committed_table(o, &c);
    for (int b = 0; b < t.bins; b++)
      bad += t.mantissa[b] != c.mantissa[b] || t.shift[b] != c.shift[b] ||
             (b + 1 < t.bins && t.threshold[b] != c.threshold[b]);
    printf("%-8s %d bins, %s\n", order_names[o], c.bins, bad ? "DIFFERS" : "same");
  }
  if (bad) {
    printf("FAILED: regenerate the table\n");
    exit(1);
  }
}

static void part_loops(int symbols) {
  /* residuals in cycles per symbol, interference levels standing for the
     clean pull-in corner and the echo profiles at the equalizer output */
  static const double residuals[] = {0.002, 0.005, 0.01, 0.03, 0.05, 0.06};
  static const double levels[] = {-30, -25, -20, -15};
  printf("\nPhase loop with its gears and frequency term, %d seeds a point, %d symbols a run:\n"
         "acquisitions locked at the end, and the median symbol of the first narrow gear\n",
         SEEDS, symbols);
  for (int o = 1; o <= 3; o += 2) {
    table_t t;
    committed_table(o, &t);
    loop_cfg present = {0, old_wide_slow[o], old_narrow_slow[o], 0, (int64_t)1 << 25, 640, 320};
    loop_cfg ring = {1, ring_wide_slow[o], ring_narrow_slow[o], ring_freq_shift[o], (int64_t)1 << 27, 640, 320};
    const loop_cfg *cfgs[2] = {&present, &ring};
    const char *label[2] = {"present", "ring"};
    printf("%-8s %-8s %5s", order_names[o], "detector", "dB");
    for (int r = 0; r < 6; r++) printf("  %5.1f%% Rs   ", 100 * residuals[r]);
    printf("\n");
    for (int k = 0; k < 2; k++)
      for (int i = 0; i < 4; i++) {
        printf("%-8s %-8s %5.0f", order_names[o], label[k], levels[i]);
        for (int r = 0; r < 6; r++) {
          int locked = 0, times[SEEDS], count = 0;
          for (int seed = 1; seed <= SEEDS; seed++) {
            int at;
            locked += run_loop(o, cfgs[k], &t, residuals[r], levels[i], symbols, (uint64_t)seed * 1000 + r, &at);
            if (at >= 0) times[count++] = at;
          }
          for (int a = 0; a < count; a++)
            for (int b = a + 1; b < count; b++)
              if (times[b] < times[a]) {
                int x = times[a];
                times[a] = times[b];
                times[b] = x;
              }
          printf("  %2d/%2d %6d", locked, SEEDS, count ? times[count / 2] : -1);
        }
        printf("\n");
      }
  }
}

int main(int argc, char **argv) {
  const char *what = argc > 1 ? argv[1] : "all";
  part_table_check();
  if (!strcmp(what, "all") || !strcmp(what, "stats")) part_statistics();
  for (int k = 0; k < 2 && argc > 5 + 3 * k; k++) {
    int o = k ? 3 : 1;
    ring_wide_slow[o] = atoi(argv[3 + 3 * k]);
    ring_narrow_slow[o] = atoi(argv[4 + 3 * k]);
    ring_freq_shift[o] = atoi(argv[5 + 3 * k]);
  }
  if (!strcmp(what, "all") || !strcmp(what, "bandwidths")) part_bandwidths();
  if (!strcmp(what, "all") || !strcmp(what, "loops")) part_loops(argc > 2 ? atoi(argv[2]) : 20000);
  return 0;
}
