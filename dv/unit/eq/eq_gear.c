#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eq_model.h"

/* Runs stay in constant modulus with the phase loop on, as in PHASE before
   LMS. Each symbol is classed by the true phase error at the slicer over the
   figure's own window of 1,024 symbols: locked when it stayed within 10
   degrees of a multiple of 90, unlocked when it passed 22.5 degrees. */

/* Absent from the model of release 1.0, whose thresholds are built in */
void eqm_gear(int order, int64_t enter, int64_t exit_threshold) __attribute__((weak));
void eqs_start(int ch, double offset);
void eqs_rotate(int ch, int re, int im, int *out_re, int *out_im);

#define SYMBOLS 30000
#define SLOT 8
#define HISTORY 64
#define DELAY 20 /* symbols from the drawn symbol to its slicer input */
#define WINDOW 1024
#define TRUTH_SHIFT 6 /* leaky phase reference of 64 symbols */
#define LOCKED_DEGREES 10.0
#define UNLOCKED_DEGREES 22.5
#define MAX_SAMPLES 4000000
#define NEVER_ENTER ((int64_t)1 << 40)
#define NEVER_EXIT (-((int64_t)1 << 40))
#define DWELL 2048 /* symbols of the sequencer's carrier dwell */

static const char *names[5] = {"16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM"};
static const int limit[5] = {3, 5, 7, 11, 15};
static const int corner[5] = {3, 3, 7, 7, 15};
static const double energy[5] = {10, 20, 42, 82, 170};

/* Release thresholds and the ones of this build, in units of the mean lock
   input (the figure over 2^10) */
static const int release_enter[5] = {640, 640, 640, 640, 640};
static const int release_exit[5] = {320, 320, 320, 320, 320};
static int build_enter[5] = {640, 640, 640, 640, 640};
static int build_exit[5] = {512, 512, 512, 480, 512};

/* ---------------------------------------------------------------- random */
static uint64_t rng;

static double uniform(void) {
  rng ^= rng << 13;
  rng ^= rng >> 7;
  rng ^= rng << 17;
  return ((rng >> 11) + 0.5) / 9007199254740992.0;
}

static double gaussian(void) {
  double radius = uniform();
  double angle = uniform();
  return sqrt(-2 * log(radius)) * cos(2 * M_PI * angle);
}

static void draw(int order, double *re, double *im) {
  int a, b;
  do {
    a = 2 * (int)(uniform() * (limit[order] + 1)) - limit[order];
    b = 2 * (int)(uniform() * (limit[order] + 1)) - limit[order];
  } while (abs(a) > corner[order] && abs(b) > corner[order]);
  *re = a;
  *im = b;
}

static void set_gear(int order, int64_t enter, int64_t exit_threshold) {
  if (eqm_gear) eqm_gear(order, enter, exit_threshold);
}

/* ------------------------------------------------------------------ runs */
/* Frequency error at each narrow entry in % Rs, and whether the gear was
   lost again, over the runs since the last reset of the count */
#define MAX_ENTRIES 100000
static double entry_error[MAX_ENTRIES];
static int entry_lost[MAX_ENTRIES];
static int entries;

enum { CLASS_OTHER, CLASS_WIDE_UNLOCKED, CLASS_NARROW_LOCKED };

typedef struct {
  int entries;       /* switches to the narrow gear */
  int losses;        /* switches back to wide */
  int false_losses;  /* of those, with the loop locked over the whole window */
  int first_narrow;  /* symbol of the first narrow gear, -1 for none */
  int longest_wide;  /* longest stay in the wide gear after a loss, to the next entry */
  int slips;         /* true unlocks in the narrow gear */
  int early;         /* entries with the phase error past 22.5 degrees in the window */
  int regained;      /* losses followed by a new entry */
  int regained_early; /* of those, within DWELL symbols */
  double interference; /* dB at the slicer to the constellation, locked symbols */
  double decision;     /* mean decision error figure F of the narrow gear while locked */
  long decisions;
} run_t;

/* One acquisition in constant modulus. residual: carrier at the equalizer
   input in cycles per symbol; interference: AWGN in dB to the constellation
   power, or below -90 for none. Each symbol's figure goes to figures[] with
   its class when figures is given. */
static run_t run(int order, double interference, double residual, uint64_t seed, float *figures,
                 unsigned char *classes, long *count) {
  run_t r = {0, 0, 0, -1, 0, 0, 0, 0, 0, 0, 0, 0};
  int entry = -1;
  double sym_re[HISTORY] = {0}, sym_im[HISTORY] = {0};
  double clean_re[2 * HISTORY] = {0}, clean_im[2 * HISTORY] = {0};
  double sigma = interference < -90 ? 0 : 512 * sqrt(energy[order] / 2 * pow(10, interference / 10));
  double ref_re = 0, ref_im = 0, noise = 0, power = 0;
  int last_over = -WINDOW, last_off = -WINDOW, gear = 0, lost_at = -1, symbol = 0;
  rng = seed * 0x9E3779B97F4A7C15ull + 777;
  eqm_reset(0);
  eqs_start(0, residual / 2);
  for (int k = 0; k < HISTORY; k++) draw(order, &sym_re[k], &sym_im[k]);
  for (int n = 0; n < SYMBOLS; n++) {
    if (n % SLOT == 0)
      eqm_slot(0, order, 0, EQM_CMA, 0, 0, 1, 1, EQM_GAIN(6, 7, 7, 13), EQM_GAIN(8, 10, 12, 19),
               EQM_GAIN(13, 13, 11, 20), 10);
    memmove(&sym_re[1], &sym_re[0], sizeof(double) * (HISTORY - 1));
    memmove(&sym_im[1], &sym_im[0], sizeof(double) * (HISTORY - 1));
    draw(order, &sym_re[0], &sym_im[0]);
    for (int half = 0; half < 2; half++) {
      const int c = 8;
      double re, im;
      if (half == 0) {
        re = sym_re[c];
        im = sym_im[c];
      } else {
        re = 0.6 * (sym_re[c] + sym_re[c - 1]) - 0.1 * (sym_re[c + 1] + sym_re[c - 2]);
        im = 0.6 * (sym_im[c] + sym_im[c - 1]) - 0.1 * (sym_im[c + 1] + sym_im[c - 2]);
      }
      memmove(&clean_re[1], &clean_re[0], sizeof(double) * (2 * HISTORY - 1));
      memmove(&clean_im[1], &clean_im[0], sizeof(double) * (2 * HISTORY - 1));
      clean_re[0] = re;
      clean_im[0] = im;
      int in_re = (int)lround(512 * clean_re[8] + sigma * gaussian());
      int in_im = (int)lround(512 * clean_im[8] + sigma * gaussian());
      in_re = in_re > 32767 ? 32767 : (in_re < -32768 ? -32768 : in_re);
      in_im = in_im > 32767 ? 32767 : (in_im < -32768 ? -32768 : in_im);
      int rot_re, rot_im, z_re, z_im, d_re, d_im, held, post_valid, post;
      eqs_rotate(0, in_re, in_im, &rot_re, &rot_im);
      if (!eqm_sample(0, 1, rot_re, rot_im, half == 0, 0, EQM_NO_RESTART, &z_re, &z_im, &d_re, &d_im, &held,
                      &post_valid, &post))
        continue;

      /* true phase error, folded to +-45 degrees */
      double s_re = sym_re[DELAY], s_im = sym_im[DELAY];
      double p_re = z_re * s_re + z_im * s_im, p_im = z_im * s_re - z_re * s_im;
      ref_re += (p_re - ref_re) / (1 << TRUTH_SHIFT);
      ref_im += (p_im - ref_im) / (1 << TRUTH_SHIFT);
      double error = atan2(ref_im, ref_re) * 180 / M_PI;
      error = fmod(error + 45 + 360, 90) - 45;
      int was_locked = symbol - last_off >= WINDOW && symbol >= WINDOW;
      if (fabs(error) > UNLOCKED_DEGREES) last_over = symbol;
      if (fabs(error) > LOCKED_DEGREES) last_off = symbol;
      int locked = symbol - last_off >= WINDOW && symbol >= WINDOW;
      int unlocked = symbol - last_over < WINDOW;

      /* interference at the slicer on locked symbols, the phase taken out */
      if (locked) {
        double angle = atan2(ref_im, ref_re);
        double a = 512 * hypot(s_re, s_im);
        double e_re = z_re - 512 * (s_re * cos(angle) - s_im * sin(angle));
        double e_im = z_im - 512 * (s_re * sin(angle) + s_im * cos(angle));
        noise += e_re * e_re + e_im * e_im;
        power += a * a;
      }

      int now = eqm_loop(0, 2);
      double figure = eqm_loop(0, 3) / 1024.0;
      if (now && !gear) {
        if (entry >= 0 && entries < MAX_ENTRIES) entries++;
        entry = entries < MAX_ENTRIES ? entries : -1;
        if (entry >= 0) {
          entry_error[entry] = fabs(residual - ldexp((double)eqm_loop(0, 1), -31)) * 100;
          entry_lost[entry] = 0;
        }
        r.early += unlocked;
        r.entries++;
        if (r.first_narrow < 0) r.first_narrow = symbol;
        if (lost_at >= 0) {
          int stay = symbol - lost_at;
          r.longest_wide = stay > r.longest_wide ? stay : r.longest_wide;
          r.regained += 1;
          r.regained_early += stay <= DWELL;
        }
        lost_at = -1;
      } else if (!now && gear) {
        r.losses++;
        if (entry >= 0) entry_lost[entry] = 1;
        r.false_losses += locked;
        lost_at = symbol;
      }
      if (now && gear && was_locked && last_over == symbol) r.slips++;
      gear = now;
      if (now && locked) {
        r.decision += eqm_avg(0) >> 8;
        r.decisions++;
      }
      if (figures && *count < MAX_SAMPLES) {
        int cls = (!now && unlocked) ? CLASS_WIDE_UNLOCKED : (now && locked) ? CLASS_NARROW_LOCKED : CLASS_OTHER;
        if (cls != CLASS_OTHER) {
          figures[*count] = (float)figure;
          classes[*count] = (unsigned char)cls;
          (*count)++;
        }
      }
      symbol++;
    }
  }
  if (entry >= 0) entries++;
  r.interference = power > 0 ? 10 * log10(noise / power) : NAN;
  return r;
}

/* ------------------------------------------------------------ statistics */
typedef struct {
  long n;
  double mean, spread, low, high, q001, q01, q99, q999;
} dist_t;

static int compare_float(const void *a, const void *b) {
  float x = *(const float *)a, y = *(const float *)b;
  return (x > y) - (x < y);
}

static int compare_double(const void *a, const void *b) {
  double x = *(const double *)a, y = *(const double *)b;
  return (x > y) - (x < y);
}

static dist_t distribution(const float *figures, const unsigned char *classes, long count, int cls) {
  dist_t d = {0};
  float *pick = malloc(sizeof(float) * (count ? count : 1));
  double sum = 0, square = 0;
  for (long i = 0; i < count; i++)
    if (classes[i] == cls) {
      pick[d.n++] = figures[i];
      sum += figures[i];
      square += (double)figures[i] * figures[i];
    }
  if (d.n) {
    qsort(pick, d.n, sizeof(float), compare_float);
    d.mean = sum / d.n;
    d.spread = sqrt(square / d.n - d.mean * d.mean);
    d.low = pick[0];
    d.high = pick[d.n - 1];
    d.q001 = pick[(long)(0.001 * (d.n - 1))];
    d.q01 = pick[(long)(0.01 * (d.n - 1))];
    d.q99 = pick[(long)(0.99 * (d.n - 1))];
    d.q999 = pick[(long)(0.999 * (d.n - 1))];
  }
  free(pick);
  return d;
}

/* Interference levels: the stated worst case and the clean end */
#define LEVELS 2
static double levels[LEVELS] = {-21, -100};
static const char *level_names[LEVELS] = {"worst", "clean"};
static int first_order = 0, last_order = 4;

/* Residuals of the locked runs, and of the unlocked runs, which lie beyond
   the range of f (6.25% Rs), so the loop keeps turning and a pull-in's tail
   is not counted as unlocked */
static const double locked_residuals[] = {0.002, 0.005, 0.02};
static const double unlocked_residuals[] = {0.07, 0.08, 0.10, 0.12};
#define LOCKED_RESIDUALS 3
#define UNLOCKED_RESIDUALS 4

static dist_t wide_figures[5][LEVELS], narrow_figures[5][LEVELS];

static void part_figures(int seeds) {
  float *figures = malloc(sizeof(float) * MAX_SAMPLES);
  unsigned char *classes = malloc(MAX_SAMPLES);
  printf("Lock figure (mean lock input over the last 1,024 symbols, A / 2^10) in the wide gear while\n"
         "unlocked and in the narrow gear while locked; constant modulus from blind start, %d symbols a run,\n"
         "%d seeds per residual. Locked runs: residuals 0.2, 0.5 and 2%% Rs, narrow gear never left.\n"
         "Unlocked runs: residuals 7, 8, 10 and 12%% Rs, wide gear never left. n counts symbols;\n"
         "neighbouring figures are correlated over about 1,024 symbols.\n",
         SYMBOLS, seeds);
  printf("%-8s %-7s %-13s %9s %8s %7s %8s %8s %8s %8s %8s %8s %7s\n", "order", "level", "class", "n", "mean",
         "sd", "min", "0.1%", "1%", "99%", "99.9%", "max", "slicer");
  for (int o = first_order; o <= last_order; o++)
    for (int l = 0; l < LEVELS; l++) {
      long count = 0;
      double interference = 0, decision = 0;
      long decisions = 0;
      int runs = 0, slips = 0, locked_runs = 0;
      set_gear(o, (int64_t)640 << 10, NEVER_EXIT);
      for (int k = 0; k < LOCKED_RESIDUALS; k++)
        for (int seed = 1; seed <= seeds; seed++) {
          run_t r = run(o, levels[l], locked_residuals[k] * (seed & 1 ? 1 : -1), (uint64_t)seed * 31 + k, figures,
                        classes, &count);
          if (!isnan(r.interference)) {
            interference += r.interference;
            locked_runs++;
          }
          decision += r.decision;
          decisions += r.decisions;
          slips += r.slips;
          runs++;
        }
      for (int i = 0; i < count; i++)
        if (classes[i] == CLASS_WIDE_UNLOCKED) classes[i] = CLASS_OTHER;
      dist_t narrow = distribution(figures, classes, count, CLASS_NARROW_LOCKED);
      count = 0;
      set_gear(o, NEVER_ENTER, NEVER_EXIT);
      for (int k = 0; k < UNLOCKED_RESIDUALS; k++)
        for (int seed = 1; seed <= seeds; seed++)
          run(o, levels[l], unlocked_residuals[k] * (seed & 1 ? 1 : -1), (uint64_t)seed * 37 + k, figures, classes,
              &count);
      dist_t wide = distribution(figures, classes, count, CLASS_WIDE_UNLOCKED);
      wide_figures[o][l] = wide;
      narrow_figures[o][l] = narrow;
      printf("%-8s %-7s %-13s %9ld %8.1f %7.1f %8.1f %8.1f %8.1f %8.1f %8.1f %8.1f\n", names[o], level_names[l],
             "wide, unlock", wide.n, wide.mean, wide.spread, wide.low, wide.q001, wide.q01, wide.q99, wide.q999,
             wide.high);
      printf("%-8s %-7s %-13s %9ld %8.1f %7.1f %8.1f %8.1f %8.1f %8.1f %8.1f %8.1f %6.1f  (%d slips in %d runs, F %.0f)\n",
             names[o], level_names[l], "narrow, lock", narrow.n, narrow.mean, narrow.spread, narrow.low, narrow.q001,
             narrow.q01, narrow.q99, narrow.q999, narrow.high, locked_runs ? interference / locked_runs : NAN, slips, runs,
             decisions ? decision / decisions : NAN);
      fflush(stdout);
    }
  for (int o = 0; o < 5; o++) set_gear(o, (int64_t)release_enter[o] << 10, (int64_t)release_exit[o] << 10);
  free(figures);
  free(classes);
}

/* The rule: entry at least three spreads above the unlocked wide-gear mean,
   exit at least four below the locked narrow-gear mean, at both ends */
static void part_rule(void) {
  printf("\nRule at both levels: lowest entry = wide mean + 3 sd, highest exit = narrow mean - 4 sd\n");
  printf("%-8s %10s %10s %10s %10s   %s\n", "order", "entry >=", "exit <=", "build in", "build out", "");
  for (int o = first_order; o <= last_order; o++) {
    double entry = -1e9, exit_max = 1e9;
    for (int l = 0; l < LEVELS; l++) {
      double e = wide_figures[o][l].mean + 3 * wide_figures[o][l].spread;
      double x = narrow_figures[o][l].mean - 4 * narrow_figures[o][l].spread;
      entry = e > entry ? e : entry;
      exit_max = x < exit_max ? x : exit_max;
    }
    int ok = build_enter[o] >= entry && build_exit[o] <= exit_max && build_exit[o] < build_enter[o];
    printf("%-8s %10.1f %10.1f %10d %10d   %s\n", names[o], entry, exit_max, build_enter[o], build_exit[o],
           ok ? "met" : "NOT MET");
  }
}

/* Acquisitions with a set of thresholds: narrow entries, losses and the
   losses with the loop locked, the first narrow gear and the longest stay
   in the wide gear after such a loss */
static void part_check(int seeds, const char *label, const int *enter, const int *exit_threshold) {
  static const double residuals[] = {0.002, 0.005, 0.02, 0.05};
  printf("\nAcquisitions, %s thresholds, %d seeds at each of the residuals 0.2, 0.5, 2 and 5%% Rs, %d symbols.\n"
         "false: losses with the loop locked over the whole window; early: entries with the phase error past\n"
         "22.5 degrees in the window; never: runs without a narrow gear; regained: losses followed by a new\n"
         "entry within %d symbols, of all followed by one; df: median frequency error at entry of the entries\n"
         "kept and of those lost again\n",
         label, seeds, SYMBOLS, DWELL);
  printf("%-8s %-7s %6s %6s %8s %8s %7s %7s %7s %11s %9s %9s %8s %8s\n", "order", "level", "enter", "exit",
         "entries", "losses", "false", "early", "never", "median 1st", "regained", "longest", "df kept", "df lost");
  for (int o = first_order; o <= last_order; o++) {
    set_gear(o, (int64_t)enter[o] << 10, (int64_t)exit_threshold[o] << 10);
    for (int l = 0; l < LEVELS; l++) {
      int entered = 0, losses = 0, false_losses = 0, early = 0, never = 0, longest = 0, count = 0;
      int regained = 0, regained_early = 0;
      entries = 0;
      int *firsts = malloc(sizeof(int) * 4 * seeds);
      for (int k = 0; k < 4; k++)
        for (int seed = 1; seed <= seeds; seed++) {
          run_t r = run(o, levels[l], residuals[k] * (seed & 1 ? 1 : -1), (uint64_t)seed * 41 + k, NULL, NULL, NULL);
          entered += r.entries;
          early += r.early;
          losses += r.losses;
          false_losses += r.false_losses;
          never += r.first_narrow < 0;
          if (r.first_narrow >= 0) firsts[count++] = r.first_narrow;
          longest = r.longest_wide > longest ? r.longest_wide : longest;
          regained += r.regained;
          regained_early += r.regained_early;
        }
      for (int a = 0; a < count; a++)
        for (int b = a + 1; b < count; b++)
          if (firsts[b] < firsts[a]) {
            int x = firsts[a];
            firsts[a] = firsts[b];
            firsts[b] = x;
          }
      /* median frequency error at entry of the entries kept and lost */
      double kept[MAX_ENTRIES / 2], lost[MAX_ENTRIES / 2];
      int kept_count = 0, lost_count = 0;
      for (int i = 0; i < entries && i < MAX_ENTRIES / 2; i++) {
        if (entry_lost[i])
          lost[lost_count++] = entry_error[i];
        else
          kept[kept_count++] = entry_error[i];
      }
      qsort(kept, kept_count, sizeof(double), compare_double);
      qsort(lost, lost_count, sizeof(double), compare_double);
      char back[24];
      snprintf(back, sizeof(back), "%d/%d", regained_early, regained);
      printf("%-8s %-7s %6d %6d %8d %8d %7d %7d %7d %11d %9s %9d %7.3f%% %7.3f%%\n", names[o], level_names[l],
             enter[o], exit_threshold[o], entered, losses, false_losses, early, never, count ? firsts[count / 2] : -1,
             back, longest, kept_count ? kept[kept_count / 2] : NAN, lost_count ? lost[lost_count / 2] : NAN);
      free(firsts);
      fflush(stdout);
    }
    set_gear(o, (int64_t)release_enter[o] << 10, (int64_t)release_exit[o] << 10);
  }
}

int main(int argc, char **argv) {
  const char *what = argc > 1 ? argv[1] : "all";
  int seeds = argc > 2 ? atoi(argv[2]) : 16;
  /* thresholds to check, as ten numbers: entry and exit per order */
  if (argc > 4) {
    first_order = last_order = atoi(argv[3]);
    levels[0] = atof(argv[4]);
  }
  if (argc > 14)
    for (int o = 0; o < 5; o++) {
      build_enter[o] = atoi(argv[5 + 2 * o]);
      build_exit[o] = atoi(argv[6 + 2 * o]);
    }
  if (!eqm_gear) {
    /* the model of release 1.0 runs its own thresholds */
    part_check(seeds, "release", release_enter, release_exit);
    return 0;
  }
  if (!strcmp(what, "all") || !strcmp(what, "figures")) {
    part_figures(seeds);
    part_rule();
  }
  if (!strcmp(what, "all") || !strcmp(what, "check")) {
    part_check(seeds, "release", release_enter, release_exit);
    part_check(seeds, "per-order", build_enter, build_exit);
  }
  return 0;
}
