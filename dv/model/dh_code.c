#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "dh_model.h"

/* GALOIS FIELD */
static uint8_t gf_exp[512];
static uint8_t gf_log[256];
static uint8_t rs_gen[DH_RS_PARITY + 1];
static int gf_ready;

static void gf_init(void) {
  int x = 1;
  if (gf_ready) return;
  for (int i = 0; i < 255; i++) {
    gf_exp[i] = (uint8_t)x;
    gf_log[x] = (uint8_t)i;
    x <<= 1;
    if (x & 0x100) x ^= 0x11D;
  }
  for (int i = 255; i < 512; i++) gf_exp[i] = gf_exp[i - 255];

  /* generator with roots a^0 .. a^15, highest degree first */
  memset(rs_gen, 0, sizeof rs_gen);
  rs_gen[0] = 1;
  for (int i = 0; i < DH_RS_PARITY; i++) {
    uint8_t next[DH_RS_PARITY + 1] = {0};
    for (int j = 0; j <= i; j++) {
      next[j] ^= rs_gen[j];
      next[j + 1] ^= dh_gf_mul(rs_gen[j], gf_exp[i]);
    }
    memcpy(rs_gen, next, sizeof next);
  }
  gf_ready = 1;
}

uint8_t dh_gf_mul(uint8_t a, uint8_t b) {
  if (!a || !b) return 0;
  return gf_exp[gf_log[a] + gf_log[b]];
}

static uint8_t gf_inv(uint8_t a) { return gf_exp[255 - gf_log[a]]; }

static uint8_t gf_pow(int e) {
  e %= 255;
  if (e < 0) e += 255;
  return gf_exp[e];
}

/* RS ENCODER */
void dh_rs_encode(const uint8_t msg[DH_TS_BYTES], uint8_t code[DH_PKT_BYTES]) {
  uint8_t rem[DH_RS_PARITY] = {0};
  gf_init();
  for (int i = 0; i < DH_TS_BYTES; i++) {
    uint8_t feedback = msg[i] ^ rem[0];
    memmove(rem, rem + 1, DH_RS_PARITY - 1);
    rem[DH_RS_PARITY - 1] = 0;
    if (feedback)
      for (int j = 0; j < DH_RS_PARITY; j++) rem[j] ^= dh_gf_mul(rs_gen[j + 1], feedback);
  }
  memcpy(code, msg, DH_TS_BYTES);
  memcpy(code + DH_TS_BYTES, rem, DH_RS_PARITY);
}

/* RS DECODER */
/* Byte i of the packet is the coefficient of x^(203 - i). */
int dh_rs_decode(uint8_t code[DH_PKT_BYTES], int *bits) {
  uint8_t synd[DH_RS_PARITY];
  uint8_t lambda[DH_RS_PARITY + 1] = {1}, prev[DH_RS_PARITY + 1] = {1};
  uint8_t omega[DH_RS_PARITY] = {0};
  int errors = 0, nonzero = 0, length = 0, shift = 1;
  uint8_t prev_discrepancy = 1;
  int positions[DH_RS_PARITY];
  uint8_t values[DH_RS_PARITY];

  gf_init();
  if (bits) *bits = 0;

  /* syndromes */
  for (int i = 0; i < DH_RS_PARITY; i++) {
    uint8_t s = 0, root = gf_exp[i];
    for (int k = 0; k < DH_PKT_BYTES; k++) s = dh_gf_mul(s, root) ^ code[k];
    synd[i] = s;
    nonzero |= s;
  }
  if (!nonzero) return 0;

  /* Berlekamp-Massey */
  for (int n = 0; n < DH_RS_PARITY; n++) {
    uint8_t d = synd[n];
    for (int i = 1; i <= length; i++) d ^= dh_gf_mul(lambda[i], synd[n - i]);
    if (!d) {
      shift++;
      continue;
    }
    uint8_t scale = dh_gf_mul(d, gf_inv(prev_discrepancy));
    uint8_t saved[DH_RS_PARITY + 1];
    memcpy(saved, lambda, sizeof saved);
    for (int i = 0; i + shift <= DH_RS_PARITY; i++) lambda[i + shift] ^= dh_gf_mul(scale, prev[i]);
    if (2 * length <= n) {
      length = n + 1 - length;
      memcpy(prev, saved, sizeof saved);
      prev_discrepancy = d;
      shift = 1;
    } else {
      shift++;
    }
  }
  if (length > DH_RS_T) return -1;

  /* error evaluator omega = S * lambda mod x^16 */
  for (int i = 0; i < DH_RS_PARITY; i++)
    for (int j = 0; j <= i && j <= length; j++) omega[i] ^= dh_gf_mul(lambda[j], synd[i - j]);

  /* Chien search over the 204 real positions */
  for (int k = 0; k < DH_PKT_BYTES; k++) {
    int power = DH_PKT_BYTES - 1 - k;
    uint8_t x_inv = gf_pow(-power), sum = 0;
    for (int i = 0; i <= length; i++) sum ^= dh_gf_mul(lambda[i], gf_pow(-power * i));
    if (sum) continue;

    /* Forney with first root a^0: e = X * omega(X^-1) / lambda'(X^-1) */
    uint8_t num = 0, den = 0;
    for (int i = 0; i < DH_RS_PARITY; i++) num ^= dh_gf_mul(omega[i], gf_pow(-power * i));
    for (int i = 1; i <= length; i += 2) den ^= dh_gf_mul(lambda[i], gf_pow(-power * (i - 1)));
    (void)x_inv;
    if (!den) return -1;
    positions[errors] = k;
    values[errors] = dh_gf_mul(dh_gf_mul(num, gf_inv(den)), gf_pow(power));
    errors++;
  }
  if (errors != length) return -1;

  for (int i = 0; i < errors; i++) {
    code[positions[i]] ^= values[i];
    if (bits) *bits += __builtin_popcount(values[i]);
  }
  return errors;
}

/* ENERGY DISPERSAL */
static uint8_t prbs_table[DH_GROUP_PKTS * DH_TS_BYTES];
static int prbs_ready;

static void prbs_init(void) {
  unsigned reg = 0x00A9; /* stages 1..15 hold 100101010000000, stage 1 in bit 0 */
  for (int k = 0; k < DH_GROUP_PKTS * DH_TS_BYTES; k++) {
    uint8_t byte = 0;
    for (int b = 0; b < 8; b++) {
      unsigned out = ((reg >> 13) ^ (reg >> 14)) & 1;
      reg = ((reg << 1) | out) & 0x7FFF;
      byte = (uint8_t)((byte << 1) | out);
    }
    prbs_table[k] = byte;
  }
  prbs_ready = 1;
}

uint8_t dh_prbs_byte(int k) {
  if (!prbs_ready) prbs_init();
  return prbs_table[k];
}

/* The sync byte is left alone; group position 0 carries the inverted sync. */
void dh_randomize(uint8_t pkt[DH_TS_BYTES], int group_index) {
  pkt[0] = group_index == 0 ? 0xB8 : 0x47;
  for (int i = 1; i < DH_TS_BYTES; i++) pkt[i] ^= dh_prbs_byte(group_index * DH_TS_BYTES + i - 1);
}

/* CONSTELLATION */
int dh_qam_bits(int order) { return order == DH_QAM1024 ? 10 : 4 + order; }

int dh_qam_side(int order) {
  static const int side[] = {2, 3, 4, 6, 8, 16};
  return side[order];
}

int dh_qam_level(int order) {
  static const int level[] = {3, 5, 7, 11, 15, 31};
  return level[order];
}

int dh_map_valid(int order, int a, int b) {
  int side = dh_qam_side(order);
  if (a < 0 || b < 0 || a >= side || b >= side) return 0;
  if (order == DH_QAM32) return !(a == 2 && b == 2);
  if (order == DH_QAM128) return !(a >= 4 && b >= 4);
  return 1;
}

int dh_map_entries(int order) { return order == DH_QAM1024 ? 256 : 64; }

int dh_map_index(int order, int a, int b) { return order == DH_QAM1024 ? (b << 4) | a : (b << 3) | a; }

void dh_map_point(int order, int index, int *a, int *b) {
  int shift = order == DH_QAM1024 ? 4 : 3;
  *a = index & ((1 << shift) - 1);
  *b = index >> shift;
}

static int gray(int n) { return n ^ (n >> 1); }

int dh_map_default(int order, int index) {
  int a, b;
  dh_map_point(order, index, &a, &b);
  if (!dh_map_valid(order, a, b)) return 0;
  switch (order) {
    case DH_QAM16:
      return (b << 1) | a;
    case DH_QAM64:
      return (gray(b) << 2) | gray(a);
    case DH_QAM256:
      return (gray(b) << 3) | gray(a);
    case DH_QAM1024:
      return (gray(b) << 4) | gray(a);
    default: {
      int n = 0;
      for (int i = 0; i < index; i++)
        if (dh_map_valid(order, i & 7, i >> 3)) n++;
      return gray(n);
    }
  }
}

/* Inverse of each channel's table, rebuilt after any change */
static int map_table[DH_MAX_CHANNELS][DH_MAP_SIZE];
static int map_order[DH_MAX_CHANNELS];
static int map_inverse[DH_MAX_CHANNELS][DH_MAP_SIZE];
static int map_inverse_ready[DH_MAX_CHANNELS];

void dh_map_load(int chan, int order) {
  map_order[chan] = order;
  for (int i = 0; i < DH_MAP_SIZE; i++) map_table[chan][i] = i < dh_map_entries(order) ? dh_map_default(order, i) : 0;
  map_inverse_ready[chan] = 0;
}

int dh_map_get(int chan, int index) { return map_table[chan][index]; }

void dh_map_set(int chan, int index, int low_bits) {
  map_table[chan][index] = low_bits;
  map_inverse_ready[chan] = 0;
}

/* Lowest valid index whose entry holds the low bits, or -1. */
int dh_map_find(int chan, int low_bits) {
  if (!map_inverse_ready[chan]) {
    int order = map_order[chan], entries = dh_map_entries(order);
    for (int v = 0; v < DH_MAP_SIZE; v++) map_inverse[chan][v] = -1;
    for (int i = entries - 1; i >= 0; i--) {
      int a, b;
      dh_map_point(order, i, &a, &b);
      if (dh_map_valid(order, a, b) && map_table[chan][i] >= 0 && map_table[chan][i] < DH_MAP_SIZE)
        map_inverse[chan][map_table[chan][i]] = i;
    }
    map_inverse_ready[chan] = 1;
  }
  return low_bits >= 0 && low_bits < DH_MAP_SIZE ? map_inverse[chan][low_bits] : -1;
}

/* SLICER */
static int slice_rail(double v, int level) {
  int d = 2 * (int)floor(v / 2) + 1;
  return d > level ? level : d < -level ? -level : d;
}

void dh_slice(int order, double re, double im, int *dec_re, int *dec_im) {
  int level = dh_qam_level(order);
  int x = slice_rail(re, level), y = slice_rail(im, level);
  int limit = order == DH_QAM32 ? 3 : order == DH_QAM128 ? 7 : level;
  if (abs(x) > limit && abs(y) > limit) {
    if (fabs(re) >= fabs(im))
      y = y > 0 ? limit : -limit;
    else
      x = x > 0 ? limit : -limit;
  }
  *dec_re = x;
  *dec_im = y;
}
