#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

/* Verilator builds this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

/* The simulator compiles one C file, so the model comes in here. */
#include "../model/dh_back.c"
#include "../model/dh_code.c"
#include "../model/dh_front.c"
#include "../model/dh_tx.c"

/* TRANSMITTER */
void dh_dpi_tx_sample(int chan, int *re, int *im) { dh_tx_sample(chan, re, im); }

/* SCOREBOARD REFERENCE */
int dh_dpi_expected(int chan, int index, unsigned char *data) { return dh_expected_packet(chan, index, data); }

/* Transmitted symbol k as decision levels; returns 0 before it exists. */
int dh_dpi_tx_symbol(int chan, int k, int *re, int *im) {
  int bits;
  return dh_tx_symbol(chan, k, re, im, &bits);
}

/* STAGE MODELS */
int dh_dpi_demap(int chan, int epoch, int re, int im) { return dh_demap_epoch(chan, epoch, re, im); }

void dh_dpi_demap_restart(int chan) { dh_demap_reset(chan); }

void dh_dpi_stage_push(int stage, int chan, int epoch, int re, int im) { dh_stage_push(stage, chan, epoch, re, im); }

int dh_dpi_stage_compare(int stage, int chan, int epoch, int re, int im) {
  return dh_stage_compare(stage, chan, epoch, re, im);
}

int dh_dpi_stage_report(int stage, double limit_db) { return dh_stage_report(stage, limit_db); }

void dh_dpi_trace_symbol(int chan, int epoch, int bits, int nbits) { dh_trace_symbol(chan, epoch, bits, nbits); }

int dh_dpi_trace_fsync(int chan, int epoch, int data, int sop, int group) {
  return dh_trace_fsync_byte(chan, epoch, data, sop, group);
}

int dh_dpi_trace_deint(int chan, int epoch, int data, int sop, int group) {
  return dh_trace_deint_byte(chan, epoch, data, sop, group);
}

int dh_dpi_trace_back_report(void) { return dh_trace_back_report(); }

/* Next packet of the model's back end run on the design's deinterleaver
   bytes: returns -1 when it has none, else its error flag. */
int dh_dpi_model_packet(int chan, unsigned char *data) {
  int tei;
  return dh_rx_pop_packet(chan, data, &tei) ? tei : -1;
}

void dh_dpi_stage_slot_end(int stage, int chan, int epoch) { dh_stage_slot_end(stage, chan, epoch); }

/* A SETPOINT of zero selects the built-in value of the active order, and
   the order codes above 256-QAM take the 256-QAM value. */
void dh_dpi_agc_slot_exit(int chan, int epoch, int setpoint, int order) {
  static const int builtin[] = {2560, 5120, 10752, 20992, 43520};
  dh_stage_slot_exit(DH_STAGE_AGC, chan, epoch, setpoint ? setpoint : builtin[order >= 0 && order < 5 ? order : 4]);
}

#include "dh_tb_sw.c"

#ifdef __cplusplus
}
#endif
