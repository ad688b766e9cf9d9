#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dh_model.h"

static int failures;

#define CHECK(cond, ...)          \
  do {                            \
    if (!(cond)) {                \
      printf("FAIL: " __VA_ARGS__); \
      printf("\n");               \
      failures++;                 \
    }                             \
  } while (0)

/* RS ROUND TRIPS */
static void check_rs(FILE *vectors) {
  uint64_t state = 12345;
  for (int trial = 0; trial < 400; trial++) {
    uint8_t msg[DH_TS_BYTES], code[DH_PKT_BYTES], sent[DH_PKT_BYTES];
    for (int i = 0; i < DH_TS_BYTES; i++) {
      state = state * 6364136223846793005ull + 1442695040888963407ull;
      msg[i] = (uint8_t)(state >> 33);
    }
    dh_rs_encode(msg, code);
    memcpy(sent, code, sizeof code);
    if (vectors && trial < 50) {
      for (int i = 0; i < DH_PKT_BYTES; i++) fprintf(vectors, "%02x", code[i]);
      fprintf(vectors, "\n");
    }

    int errors = trial % 10;
    for (int e = 0; e < errors; e++) code[(e * 37 + trial) % DH_PKT_BYTES] ^= (uint8_t)(1 + ((trial + e) % 255));
    int bits, fixed = dh_rs_decode(code, &bits);
    if (errors <= DH_RS_T) {
      CHECK(fixed == errors, "rs trial %d: %d errors, decoder said %d", trial, errors, fixed);
      CHECK(!memcmp(code, sent, sizeof code), "rs trial %d: not restored", trial);
    } else {
      CHECK(fixed < 0 || memcmp(code, sent, sizeof code), "rs trial %d: nine errors decoded clean", trial);
    }
  }
}

/* PRBS */
static void check_prbs(void) {
  static const uint8_t start[] = {0x03, 0xF6, 0x08, 0x34};
  for (int i = 0; i < 4; i++) CHECK(dh_prbs_byte(i) == start[i], "prbs byte %d is %02x", i, dh_prbs_byte(i));
}

/* FLOAT RECEIVER */
/* At 4 MBaud every fourth input sample is a symbol centre, so a long SRRC
   matched filter at four samples per symbol and the slicer make the whole
   receiver and no interpolator is needed. The transmitter starts SER_SPAN
   symbols early, so symbol 0 has its whole pulse in the filter. */
#define SER_PER_SYMBOL 4
#define SER_SPAN 48
#define SER_TAPS (2 * SER_SPAN * SER_PER_SYMBOL + 1)

typedef struct {
  int chan;
  long sample;
  double taps[SER_TAPS];
  double unit;
  double hist_re[2 * SER_TAPS], hist_im[2 * SER_TAPS]; /* each sample twice, so a window lies in a row */
} float_rx_t;

static void float_rx_config(dh_tx_cfg_t *cfg, int order, uint64_t seed) {
  dh_tx_defaults(cfg);
  cfg->order = order;
  cfg->symbol_rate = DH_SAMPLE_RATE / SER_PER_SYMBOL;
  cfg->timing_phase = -SER_SPAN;
  cfg->filter_slot = 0;
  cfg->seed = seed;
}

static void float_rx_start(float_rx_t *f, int chan, const dh_tx_cfg_t *cfg) {
  double energy = 0;
  int side = dh_qam_side(cfg->order), count = 0;
  memset(f, 0, sizeof *f);
  f->chan = chan;
  dh_tx_init(chan, cfg);
  dh_srrc_taps(cfg->rolloff, SER_TAPS, SER_PER_SYMBOL, f->taps);
  for (int b = 0; b < side; b++)
    for (int a = 0; a < side; a++)
      if (dh_map_valid(cfg->order, a, b)) {
        energy += (2 * a + 1) * (2 * a + 1) + (2 * b + 1) * (2 * b + 1);
        count++;
      }
  f->unit = SER_PER_SYMBOL * 2047.0 * pow(10, cfg->level_dbfs / 20) / sqrt(energy / count);
}

/* Matched-filter output of the next symbol in level units; returns its index. */
static long float_rx_next(float_rx_t *f, double *out_re, double *out_im) {
  for (;;) {
    double re, im;
    long n = f->sample++;
    int slot = SER_TAPS - 1 - (int)(n % SER_TAPS);
    dh_tx_sample_float(f->chan, &re, &im);
    f->hist_re[slot] = f->hist_re[slot + SER_TAPS] = re;
    f->hist_im[slot] = f->hist_im[slot + SER_TAPS] = im;
    long centre = n - SER_SPAN * SER_PER_SYMBOL;
    if (centre < SER_SPAN * SER_PER_SYMBOL || centre % SER_PER_SYMBOL) continue;

    double yr = 0, yi = 0;
    for (int j = 0; j < SER_TAPS; j++) {
      yr += f->taps[j] * f->hist_re[slot + j];
      yi += f->taps[j] * f->hist_im[slot + j];
    }
    *out_re = yr / f->unit;
    *out_im = yi / f->unit;
    return centre / SER_PER_SYMBOL - SER_SPAN;
  }
}

/* TRANSMITTER TO BACK END OVER HARD DECISIONS */
/* With sliced set, the decisions come from the float receiver on the
   noiseless samples instead of the transmitted points. */
static void check_loopback_at(int chan, int order, int error_bytes, int lead_bits, long packets, int sliced) {
  static float_rx_t receiver;
  dh_tx_cfg_t cfg;
  dh_rx_cfg_t rcfg = {order, 3, 3};
  if (sliced)
    float_rx_config(&cfg, order, 7 + (uint64_t)chan);
  else
    dh_tx_defaults(&cfg);
  cfg.order = order;
  cfg.seed = 7 + (uint64_t)chan;
  cfg.lead_bits = lead_bits > 0 ? lead_bits : 0;
  if (error_bytes) {
    cfg.error_count = 2;
    cfg.error_packet[0] = 30;
    cfg.error_bytes[0] = error_bytes;
    cfg.error_packet[1] = 41;
    cfg.error_bytes[1] = error_bytes + 1;
  }
  if (sliced)
    float_rx_start(&receiver, chan, &cfg);
  else
    dh_tx_init(chan, &cfg);
  dh_rx_init(chan, &rcfg);

  long symbols = packets * DH_PKT_BYTES * 8 / dh_qam_bits(order);
  double dummy_re, dummy_im;
  while (!sliced && dh_tx_symbol_count(chan) < symbols) dh_tx_sample_float(chan, &dummy_re, &dummy_im);

  long expected = -1, seen = 0, tei_seen = 0, wrong = 0;
  for (long k = 0; k < symbols; k++) {
    int re, im, bits;
    if (sliced) {
      double yr, yi;
      int sent_re, sent_im;
      long at = float_rx_next(&receiver, &yr, &yi);
      dh_slice(order, yr, yi, &re, &im);
      dh_tx_symbol(chan, at, &sent_re, &sent_im, &bits);
      wrong += at != k || re != sent_re || im != sent_im;
    } else {
      dh_tx_symbol(chan, k, &re, &im, &bits);
    }
    int decoded = dh_demap(chan, re, im);
    if (k > 0) CHECK(decoded == bits, "chan %d symbol %ld: demapped %x sent %x", chan, k, decoded, bits);
    dh_rx_push_bits(chan, decoded, dh_qam_bits(order));

    uint8_t pkt[DH_TS_BYTES], ref[DH_TS_BYTES];
    int tei;
    while (dh_rx_pop_packet(chan, pkt, &tei)) {
      long index = dh_ts_packet_index(pkt);
      if (expected < 0) {
        CHECK(index % DH_GROUP_PKTS == 0, "chan %d: first packet %ld not at a group start", chan, index);
        expected = index;
      }
      CHECK(index == expected, "chan %d: packet %ld, expected %ld", chan, index, expected);
      int ref_tei = dh_expected_packet(chan, expected, ref);
      /* the forced errors sit in coded packets 30 and 41, which are source packets 30 and 41 */
      int bad = error_bytes && ((expected == 30 && error_bytes > DH_RS_T) || (expected == 41 && error_bytes + 1 > DH_RS_T));
      CHECK(ref_tei == bad, "chan %d packet %ld: model expects TEI %d", chan, expected, ref_tei);
      CHECK(tei == bad, "chan %d packet %ld: TEI %d", chan, expected, tei);
      CHECK(!memcmp(pkt, ref, DH_TS_BYTES), "chan %d packet %ld: payload differs", chan, expected);
      tei_seen += tei;
      expected++;
      seen++;
    }
  }
  CHECK(seen >= packets - 2 * DH_GROUP_PKTS - 2 * DH_IL_BRANCHES, "chan %d: only %ld packets", chan, seen);
  if (error_bytes == DH_RS_T) CHECK(tei_seen == 1, "chan %d: %ld TEI packets", chan, tei_seen);
  dh_rx_counts_t counts;
  dh_rx_counts(chan, &counts);
  CHECK(wrong == 0, "chan %d: %ld float-receiver decisions off the transmitted point", chan, wrong);
  if (lead_bits >= 0) {
    int m = dh_qam_bits(order);
    printf("loopback chan %d order %d lead %d (first sync byte at bit %d of symbol %d)%s: %ld packets from %ld, %u "
           "symbols closed two bytes\n",
           chan, order, lead_bits, lead_bits % m, lead_bits / m, sliced ? " through the float receiver" : "", seen,
           expected - seen, counts.double_bytes);
    if (m > 8) CHECK(counts.double_bytes > 0, "chan %d lead %d: no symbol closed two bytes", chan, lead_bits);
  } else {
    printf("loopback chan %d order %d errors %d: %ld packets from %ld, corrected %u bytes, %u uncorrectable\n", chan,
           order, error_bytes, seen, expected - seen, counts.corrected_bytes, counts.uncorrectable);
  }
  dh_tx_free(chan);
}

static void check_loopback(int chan, int order, int error_bytes) {
  check_loopback_at(chan, order, error_bytes, -1, 64, 0);
}

/* 1024-QAM TABLE */
/* The 256 entries must be a bijection onto 0..255, and the neighbours of a
   point along either axis must differ in one bit. */
static void check_gray_1024(void) {
  int seen[256] = {0}, distinct = 0, bad_neighbours = 0, entries = dh_map_entries(DH_QAM1024);
  CHECK(entries == 256, "1024-QAM table has %d entries", entries);
  for (int i = 0; i < entries; i++) {
    int value = dh_map_default(DH_QAM1024, i);
    CHECK(value >= 0 && value < 256, "1024-QAM entry %d is %d", i, value);
    if (value >= 0 && value < 256) seen[value]++;
  }
  for (int v = 0; v < 256; v++) {
    CHECK(seen[v] == 1, "1024-QAM low bits %02x appear %d times", v, seen[v]);
    distinct += seen[v] > 0;
  }
  for (int b = 0; b < 16; b++)
    for (int a = 0; a < 16; a++) {
      int here = dh_map_default(DH_QAM1024, dh_map_index(DH_QAM1024, a, b));
      if (a < 15 && __builtin_popcount(here ^ dh_map_default(DH_QAM1024, dh_map_index(DH_QAM1024, a + 1, b))) != 1)
        bad_neighbours++;
      if (b < 15 && __builtin_popcount(here ^ dh_map_default(DH_QAM1024, dh_map_index(DH_QAM1024, a, b + 1))) != 1)
        bad_neighbours++;
    }
  CHECK(bad_neighbours == 0, "1024-QAM table: %d neighbour pairs differ in more than one bit", bad_neighbours);
  printf("1024-QAM table: %d entries, %d distinct values, %d of 480 neighbour pairs differ in more than one bit\n",
         entries, distinct, bad_neighbours);
}

/* Decisions turned by 90 degrees from symbol SLIP_AT on must decode to the
   sent bits everywhere but at that symbol, whose MSBs see the turn. */
#define SLIP_AT 5000

static void check_slip_1024(void) {
  int chan = 2;
  dh_tx_cfg_t cfg;
  dh_rx_cfg_t rcfg = {DH_QAM1024, 3, 3};
  dh_tx_defaults(&cfg);
  cfg.order = DH_QAM1024;
  dh_tx_init(chan, &cfg);
  dh_rx_init(chan, &rcfg);
  double re, im;
  while (dh_tx_symbol_count(chan) < 2 * SLIP_AT) dh_tx_sample_float(chan, &re, &im);
  long wrong = 0, wrong_at = -1;
  for (long k = 0; k < 2 * SLIP_AT; k++) {
    int x, y, bits;
    dh_tx_symbol(chan, k, &x, &y, &bits);
    int decoded = k < SLIP_AT ? dh_demap(chan, x, y) : dh_demap(chan, -y, x);
    if (decoded != bits) {
      wrong++;
      wrong_at = k;
    }
  }
  printf("1024-QAM slip of 90 degrees at symbol %d: %ld wrong symbols, the last at %ld\n", SLIP_AT, wrong, wrong_at);
  CHECK(wrong == 1 && wrong_at == SLIP_AT, "slip: %ld wrong symbols, the last at %ld", wrong, wrong_at);
  dh_tx_free(chan);
}

/* The first sync byte of the wire must start at the lead's bit position,
   counted from the first bit of symbol 0. */
static void check_lead(int lead_bits) {
  int chan = 4;
  dh_tx_cfg_t cfg;
  dh_tx_defaults(&cfg);
  cfg.order = DH_QAM1024;
  cfg.lead_bits = lead_bits;
  dh_tx_init(chan, &cfg);
  double re, im;
  while (dh_tx_symbol_count(chan) < 4) dh_tx_sample_float(chan, &re, &im);
  unsigned wire = 0;
  for (long k = 0; k < 4; k++) {
    int sr, si, bits;
    dh_tx_symbol(chan, k, &sr, &si, &bits);
    if (k < 3) wire = (wire << 10) | (unsigned)bits;
  }
  unsigned first = (wire >> (30 - lead_bits - 8)) & 0xFF;
  CHECK(first == 0xB8, "lead %d: wire byte at bit %d is %02x, not the first sync byte B8", lead_bits, lead_bits, first);
  dh_tx_free(chan);
}

/* FLOAT RECEIVER IN AWGN */
static double square_ser(int order, double es_n0_db) {
  double side = dh_qam_side(order) * 2, es_n0 = pow(10, es_n0_db / 10);
  double p = (1 - 1 / side) * erfc(sqrt(1.5 * es_n0 / (side * side - 1)));
  return 1 - (1 - p) * (1 - p);
}

static double receive(int order, double es_n0_db, long symbols, uint64_t seed, long *errors_out) {
  static float_rx_t receiver;
  dh_tx_cfg_t cfg;
  float_rx_config(&cfg, order, seed);
  cfg.es_n0_db = es_n0_db;
  float_rx_start(&receiver, 3, &cfg);

  double error = 0, signal = 0;
  long errors = 0;
  for (long counted = 0; counted < symbols; counted++) {
    double yr, yi;
    int sr, si, bits, dr, di;
    long k = float_rx_next(&receiver, &yr, &yi);
    dh_tx_symbol(3, k, &sr, &si, &bits);
    dh_slice(order, yr, yi, &dr, &di);
    errors += dr != sr || di != si;
    error += (yr - sr) * (yr - sr) + (yi - si) * (yi - si);
    signal += sr * sr + si * si;
  }
  dh_tx_free(3);
  *errors_out = errors;
  return 10 * log10(signal / error);
}

/* Noiseless MER first, then each point with enough symbols for about 2,500
   errors at the theoretical rate; ser_judge.py sets the interval against
   SciPy's theory. */
static void check_ser(int order, double theory_db) {
  long errors;
  double mer = receive(order, 0, 100000, 31, &errors);
  printf("%d-QAM float receiver noiseless: 100000 symbols, MER %.1f dB, %ld symbol errors\n", 1 << dh_qam_bits(order),
         mer, errors);
  CHECK(mer > 65 && errors == 0, "noiseless MER %.1f dB with %ld errors", mer, errors);

  static const double offsets[] = {-0.4, 0.0, 0.4};
  for (int p = 0; p < 3; p++) {
    double es_n0_db = theory_db + offsets[p];
    long symbols = (long)ceil(2500 / square_ser(order, es_n0_db));
    mer = receive(order, es_n0_db, symbols, 101 + (uint64_t)p, &errors);
    printf("%d-QAM float receiver at Es/N0 %.3f dB: %ld symbol errors in %ld symbols, MER %.2f dB\n",
           1 << dh_qam_bits(order), es_n0_db, errors, symbols, mer);
  }
}

/* FLOATING-POINT CHAIN */
/* Transmitter, interpolator at the exact step and matched filter: every
   second output must sit on a transmitted symbol. */
static void check_chain(int order, double baud, double phase_offset) {
  int chan = 7;
  dh_tx_cfg_t cfg;
  dh_stage_cfg_t interp, mf;
  dh_tx_defaults(&cfg);
  cfg.order = order;
  cfg.symbol_rate = baud;
  cfg.filter_slot = 0;
  cfg.level_dbfs = -12;

  memset(&interp, 0, sizeof interp);
  interp.step = 2 * baud / DH_SAMPLE_RATE;
  interp.gain = 1;
  memset(&mf, 0, sizeof mf);
  mf.mf_taps = 41;
  dh_srrc_taps(0.15, 41, 2, mf.mf_coef);
  mf.gain = 0.5; /* the taps have unit energy per symbol, so the peak is two */

  /* interpolant k sits at input time k / step - 1, the first is k = -4, and
     the filter output of interpolant k leaves 20 outputs later: symbol 0 on
     interpolant 0 is filter output 25 */
  double per_input = baud / DH_SAMPLE_RATE;
  cfg.timing_phase = per_input + phase_offset;
  dh_tx_init(chan, &cfg);
  dh_stage_clear(DH_STAGE_INTERP, chan);
  dh_stage_clear(DH_STAGE_MF, chan);
  dh_stage_setup(DH_STAGE_INTERP, chan, &interp);
  dh_stage_setup(DH_STAGE_MF, chan, &mf);

  /* scale of the delivered samples: RMS of the constellation at level_dbfs */
  double scale = 2047.0 * pow(10, cfg.level_dbfs / 20);
  double rms = 0, error = 0;
  long outputs = 0, symbols = 0;
  int side = dh_qam_side(order);
  double energy = 0;
  int count = 0;
  for (int b = 0; b < side; b++)
    for (int a = 0; a < side; a++)
      if (dh_map_valid(order, a, b)) {
        energy += (2 * a + 1) * (2 * a + 1) + (2 * b + 1) * (2 * b + 1);
        count++;
      }
  double unit = scale / sqrt(energy / count);
  for (long n = 0; n < 40000; n++) {
    double re, im;
    dh_tx_sample_float(chan, &re, &im);
    dh_stage_push(DH_STAGE_INTERP, chan, 0, re, im);
    double ir, ii;
    while (dh_stage_next(DH_STAGE_INTERP, chan, &ir, &ii)) {
      dh_stage_push(DH_STAGE_MF, chan, 0, ir, ii);
      double mr, mi;
      while (dh_stage_next(DH_STAGE_MF, chan, &mr, &mi)) {
        outputs++;
        long k = (outputs - 25) / 2;
        if (outputs < 25 + 40 || (outputs - 25) % 2) continue;
        int sr, si, bits;
        if (!dh_tx_symbol(chan, k, &sr, &si, &bits)) continue;
        error += pow(mr / unit - sr, 2) + pow(mi / unit - si, 2);
        rms += sr * sr + si * si;
        symbols++;
      }
    }
  }
  double mer = 10 * log10(rms / error);
  printf("chain order %d at %.3f MBaud, phase offset %.2f: %ld symbols, MER %.1f dB\n", order, baud / 1e6,
         phase_offset, symbols, mer);
  if (phase_offset == 0) CHECK(mer > 40, "chain MER %.1f dB", mer);
  else CHECK(mer < 30, "chain MER %.1f dB with the timing off by %.2f symbol", mer, phase_offset);
  dh_tx_free(chan);
}

/* DOCUMENTED STAGES IN A ROW */
/* Transmitter into the bit-exact decimator, AGC, derotator and matched
   filter with the reference interpolator between them, at the open-loop
   alignment: the MER on the on-time outputs at 512 LSBs per level is what the
   specified chain gives before the equalizer. Slots are imitated by a gain
   update after every 16 input samples of the channel. */
static double chain_mer(int order, int decim, double baud, int shift, int settle_symbols) {
  int chan = 6;
  static const int energy[] = {10, 20, 42, 82, 170, 682};
  double step = ldexp(round(ldexp(2.0 * baud * decim / DH_SAMPLE_RATE, 24)), -24);
  double exact_baud = step * DH_SAMPLE_RATE / (2.0 * decim);
  static const double centre[] = {0, 0, 10, 0, 40};
  dh_tx_cfg_t cfg;
  dh_stage_cfg_t st;
  dh_tx_defaults(&cfg);
  cfg.order = order;
  cfg.symbol_rate = exact_baud;
  cfg.filter_slot = 0;
  cfg.timing_phase = (decim + centre[decim]) * exact_baud / DH_SAMPLE_RATE;
  dh_tx_init(chan, &cfg);
  for (int stage = 0; stage < DH_STAGE_COUNT; stage++) {
    dh_stage_clear(stage, chan);
    memset(&st, 0, sizeof st);
    st.exact = stage != DH_STAGE_INTERP;
    st.decim = decim;
    st.step = step;
    st.gain = 1;
    st.agc_setpoint = energy[order] * 256;
    st.agc_shift = shift;
    st.agc_ratio = lround(ldexp(step, 24));
    dh_srrc_set(0.15, st.mf_int);
    dh_stage_setup(stage, chan, &st);
  }

  double signal = 0, error = 0, cross = 0, power = 0;
  long outputs = 0, inputs = 0;
  for (long n = 0; n < 120000; n++) {
    int xr, xi;
    double r, i, a, b;
    dh_tx_sample(chan, &xr, &xi);
    dh_stage_push(DH_STAGE_DECIM, chan, 0, xr, xi);
    while (dh_stage_next(DH_STAGE_DECIM, chan, &r, &i)) {
      dh_stage_push(DH_STAGE_AGC, chan, 0, r, i);
      if (++inputs % 16 == 0) {
        dh_stage_slot_end(DH_STAGE_AGC, chan, 0);
        dh_stage_slot_exit(DH_STAGE_AGC, chan, 0, energy[order] * 256);
      }
      while (dh_stage_next(DH_STAGE_AGC, chan, &a, &b)) {
        dh_stage_push(DH_STAGE_INTERP, chan, 0, a, b);
        double p, q;
        while (dh_stage_next(DH_STAGE_INTERP, chan, &p, &q)) {
          dh_stage_push(DH_STAGE_DEROT, chan, 0, lround(p), lround(q));
          double u, v;
          while (dh_stage_next(DH_STAGE_DEROT, chan, &u, &v)) {
            dh_stage_push(DH_STAGE_MF, chan, 0, u, v);
            double y, z;
            while (dh_stage_next(DH_STAGE_MF, chan, &y, &z)) {
              outputs++;
              long k = (outputs - 25) / 2;
              if (k < settle_symbols || (outputs - 25) % 2) continue;
              int sr, si, bits;
              if (!dh_tx_symbol(chan, k, &sr, &si, &bits)) continue;
              error += pow(y - 512.0 * sr, 2) + pow(z - 512.0 * si, 2);
              signal += pow(512.0 * sr, 2) + pow(512.0 * si, 2);
              cross += y * 512.0 * sr + z * 512.0 * si;
              power += y * y + z * z;
            }
          }
        }
      }
    }
  }
  dh_tx_free(chan);
  /* least-squares scale g of the outputs on the symbols, and the MER left at that scale */
  double g = cross / signal, residual = power - cross * cross / signal;
  if (getenv("DH_CHAIN_STUDY")) printf("  scale %.4f, MER at that scale %.1f dB\n", g, 10 * log10(g * g * signal / residual));
  return 10 * log10(signal / error);
}

static void check_specified_chain(void) {
  static const struct {
    int order, decim;
    double baud;
  } cases[] = {{DH_QAM256, 1, 6.92e6}, {DH_QAM64, 1, 5.0e6}, {DH_QAM128, 1, 4.0e6}, {DH_QAM256, 2, 3.2e6},
               {DH_QAM256, 4, 1.9e6}, {DH_QAM1024, 1, 6.92e6}};
  for (unsigned i = 0; i < sizeof cases / sizeof cases[0]; i++)
    for (int shift = 4; shift <= 8; shift += 2)
      printf("specified chain order %d D %d %.2f MBaud AGC shift %d: MER %.1f dB\n", cases[i].order, cases[i].decim,
             cases[i].baud / 1e6, shift, chain_mer(cases[i].order, cases[i].decim, cases[i].baud, shift, 2000));
}

/* BUILT-IN MATCHED-FILTER SET */
/* Closed-form taps against the documented figures and against SciPy's set. */
static void check_srrc_set(const char *scipy_path) {
  int set[21], sum = 0, reference, count = 0;
  dh_srrc_set(0.15, set);
  for (int k = 0; k < 41; k++) sum += set[k < 20 ? k : 40 - k];
  CHECK(set[20] == 17025 && sum == 32767, "roll-off 0.15 set: centre %d, sum %d", set[20], sum);

  FILE *file = scipy_path ? fopen(scipy_path, "r") : NULL;
  CHECK(file, "no SciPy set to compare with");
  if (!file) return;
  while (count < 21 && fscanf(file, "%d", &reference) == 1) {
    CHECK(abs(reference - set[count]) <= 1, "tap %d: model %d, SciPy %d", count, set[count], reference);
    count++;
  }
  fclose(file);
  CHECK(count == 21, "SciPy set has %d words", count);
}

int main(int argc, char **argv) {
  if (argc > 2 && !strcmp(argv[1], "--ser")) {
    check_ser(DH_QAM1024, atof(argv[2]));
    printf("%s: %d failures\n", failures ? "FAILED" : "PASSED", failures);
    return failures != 0;
  }
  FILE *vectors = argc > 1 ? fopen(argv[1], "w") : NULL;
  check_prbs();
  check_srrc_set(argc > 2 ? argv[2] : NULL);
  check_rs(vectors);
  if (vectors) fclose(vectors);
  for (int order = DH_QAM16; order <= DH_QAM256; order++) check_loopback(order, order, 0);
  check_loopback(5, DH_QAM64, DH_RS_T);
  check_loopback(6, DH_QAM256, DH_RS_T);
  check_gray_1024();
  check_slip_1024();
  check_loopback(DH_QAM1024, DH_QAM1024, 0);
  check_loopback(7, DH_QAM1024, DH_RS_T);
  for (int lead = 0; lead < 10; lead++) {
    check_lead(lead);
    check_loopback_at(lead % DH_MAX_CHANNELS, DH_QAM1024, 0, lead, 200, 1);
  }
  check_chain(DH_QAM256, 6.92e6, 0);
  check_chain(DH_QAM64, 4.0e6, 0);
  check_chain(DH_QAM64, 4.0e6, 0.25);
  if (getenv("DH_CHAIN_STUDY")) check_specified_chain();
  printf("%s: %d failures\n", failures ? "FAILED" : "PASSED", failures);
  return failures != 0;
}
