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

/* TRANSMITTER TO BACK END OVER HARD DECISIONS */
static void check_loopback(int chan, int order, int error_bytes) {
  dh_tx_cfg_t cfg;
  dh_rx_cfg_t rcfg = {order, 3, 3};
  dh_tx_defaults(&cfg);
  cfg.order = order;
  cfg.seed = 7 + (uint64_t)chan;
  if (error_bytes) {
    cfg.error_count = 2;
    cfg.error_packet[0] = 30;
    cfg.error_bytes[0] = error_bytes;
    cfg.error_packet[1] = 41;
    cfg.error_bytes[1] = error_bytes + 1;
  }
  dh_tx_init(chan, &cfg);
  dh_rx_init(chan, &rcfg);

  long packets = 64, symbols = packets * DH_PKT_BYTES * 8 / dh_qam_bits(order);
  double dummy_re, dummy_im;
  while (dh_tx_symbol_count(chan) < symbols) dh_tx_sample_float(chan, &dummy_re, &dummy_im);

  long expected = -1, seen = 0, tei_seen = 0;
  for (long k = 0; k < symbols; k++) {
    int re, im, bits;
    dh_tx_symbol(chan, k, &re, &im, &bits);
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
  printf("loopback chan %d order %d errors %d: %ld packets from %ld, corrected %u bytes, %u uncorrectable\n", chan, order,
         error_bytes, seen, expected - seen, counts.corrected_bytes, counts.uncorrectable);
  dh_tx_free(chan);
}

int main(int argc, char **argv) {
  FILE *vectors = argc > 1 ? fopen(argv[1], "w") : NULL;
  check_prbs();
  check_rs(vectors);
  if (vectors) fclose(vectors);
  for (int order = DH_QAM16; order <= DH_QAM256; order++) check_loopback(order, order, 0);
  check_loopback(5, DH_QAM64, DH_RS_T);
  check_loopback(6, DH_QAM256, DH_RS_T);
  printf("%s: %d failures\n", failures ? "FAILED" : "PASSED", failures);
  return failures != 0;
}
