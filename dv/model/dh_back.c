#include <stdio.h>
#include <string.h>

#include "dh_model.h"

#define PKT_BITS (DH_PKT_BYTES * 8)
#define DEINT_CELLS (DH_IL_DEPTH * (DH_IL_BRANCHES - 1))
#define PRIME_PACKETS (DH_IL_BRANCHES - 1)
#define OUT_QUEUE 64
#define TRACE_QUEUE 4096

typedef struct {
  dh_rx_cfg_t cfg;
  int quadrant;
  int epoch;
  int pending_order; /* order from the next epoch on, -1 none */

  /* frame sync */
  int state;               /* SEARCH, VERIFY or LOCKED */
  uint8_t history;         /* last eight bits */
  int bits_to_check;       /* bits until the next sync byte ends */
  int hits, misses;
  int flywheel;            /* group index, -1 cleared */
  int confirmed;
  int sending;             /* bytes leave */
  int packet_byte;         /* byte index within the packet, while sending */
  int byte_bits;
  long sync_count;         /* candidate and checked sync positions */
  long lock_sync;          /* sync position at which lock was declared, -1 none */
  int lock_group;
  int locks;

  /* deinterleaver */
  uint8_t cells[DH_IL_BRANCHES][DEINT_CELLS];
  int cell_pos[DH_IL_BRANCHES];
  int sops;                /* sync bytes received since priming began */
  int out_byte;            /* byte index of the packet leaving */
  uint8_t packet[DH_PKT_BYTES];

  /* traces: expected frame-sync and deinterleaver bytes as (data, sop, group) */
  int trace;
  int trace_epoch;
  int fsync_queue[TRACE_QUEUE], deint_queue[TRACE_QUEUE];
  int fsync_head, fsync_tail, deint_head, deint_tail;
  long fsync_checked, deint_checked, trace_errors;

  /* output */
  uint8_t queue[OUT_QUEUE][DH_TS_BYTES];
  int queue_tei[OUT_QUEUE];
  int head, tail;
  dh_rx_counts_t counts;
} rx_t;

static rx_t rx[DH_MAX_CHANNELS];

void dh_rx_init(int chan, const dh_rx_cfg_t *cfg) {
  memset(&rx[chan], 0, sizeof rx[chan]);
  rx[chan].cfg = *cfg;
  rx[chan].pending_order = -1;
  rx[chan].flywheel = -1;
  rx[chan].lock_sync = -1;
  rx[chan].lock_group = -1;
  dh_map_load(chan, cfg->order);
}

/* Demapper order of a running channel, from its next epoch on. */
void dh_rx_retune(int chan, int order) { rx[chan].pending_order = order; }

void dh_rx_set_order(int chan, int order) {
  rx[chan].cfg.order = order;
  dh_map_load(chan, order);
}

int dh_rx_locked(int chan) { return rx[chan].state == 2; }

int dh_rx_lock_group(int chan) { return rx[chan].lock_group; }

int dh_rx_lock_count(int chan) { return rx[chan].locks; }

int dh_rx_flush(int chan) {
  int held = (rx[chan].tail - rx[chan].head + OUT_QUEUE) % OUT_QUEUE;
  rx[chan].head = rx[chan].tail;
  return held;
}

void dh_rx_set_sync(int chan, int hits, int misses) {
  rx[chan].cfg.sync_hits = hits;
  rx[chan].cfg.sync_misses = misses;
}

void dh_rx_counts(int chan, dh_rx_counts_t *counts) { *counts = rx[chan].counts; }

/* DEMAPPER */
static const int rotation_msbs[4] = {0, 2, 3, 1}; /* 0, 90, 180, 270 degrees */

void dh_demap_reset(int chan) { rx[chan].quadrant = 0; }

/* A decision of a new epoch is decoded against the first quadrant. */
int dh_demap_epoch(int chan, int epoch, int dec_re, int dec_im) {
  if (epoch != rx[chan].epoch) {
    rx[chan].quadrant = 0;
    if (rx[chan].pending_order >= 0) {
      rx[chan].cfg.order = rx[chan].pending_order;
      dh_map_load(chan, rx[chan].pending_order);
      rx[chan].pending_order = -1;
    }
  }
  rx[chan].epoch = epoch;
  return dh_demap(chan, dec_re, dec_im);
}

int dh_demap(int chan, int dec_re, int dec_im) {
  rx_t *r = &rx[chan];
  int m = dh_qam_bits(r->cfg.order);
  int quadrant = dec_re > 0 ? (dec_im > 0 ? 0 : 3) : (dec_im > 0 ? 1 : 2);
  int x = dec_re, y = dec_im;
  for (int k = 0; k < quadrant; k++) {
    int swap = x;
    x = y;
    y = -swap;
  }
  int a = (x - 1) / 2, b = (y - 1) / 2;
  /* higher entry bits are ignored */
  int low = dh_map_get(chan, dh_map_index(r->cfg.order, a, b)) & ((1 << (m - 2)) - 1);
  int msbs = rotation_msbs[(quadrant - r->quadrant) & 3];
  r->quadrant = quadrant;
  return (msbs << (m - 2)) | low;
}

/* OUTPUT PACKET */
static void emit_packet(rx_t *r, int group) {
  uint8_t code[DH_PKT_BYTES];
  int bits;
  memcpy(code, r->packet, DH_PKT_BYTES);
  int fixed = dh_rs_decode(code, &bits);
  uint8_t *out = r->queue[r->tail];
  memcpy(out, code, DH_TS_BYTES);
  out[0] = 0x47;
  for (int i = 1; i < DH_TS_BYTES; i++) out[i] ^= dh_prbs_byte(group * DH_TS_BYTES + i - 1);
  if (fixed < 0) {
    out[1] |= 0x80;
    r->counts.uncorrectable++;
  } else {
    r->counts.corrected_bytes += (uint32_t)fixed;
    r->counts.corrected_bits += (uint32_t)bits;
  }
  r->queue_tei[r->tail] = fixed < 0;
  r->tail = (r->tail + 1) % OUT_QUEUE;
  r->counts.packets++;
}

int dh_rx_pop_packet(int chan, uint8_t pkt[DH_TS_BYTES], int *tei) {
  rx_t *r = &rx[chan];
  if (r->head == r->tail) return 0;
  memcpy(pkt, r->queue[r->head], DH_TS_BYTES);
  *tei = r->queue_tei[r->head];
  r->head = (r->head + 1) % OUT_QUEUE;
  return 1;
}

/* DEINTERLEAVER */
/* Branch j delays by (11 - j) x 17 bytes. The first 11 packets after lock
   only fill the cells, and the sync byte of the first one leaves with the
   12th; its group index is that of the packet itself. */
static void deinterleave(rx_t *r, uint8_t in, int sop, int group) {
  if (sop) r->sops++;
  if (sop) r->out_byte = 0;
  int j = r->out_byte % DH_IL_BRANCHES, length = (DH_IL_BRANCHES - 1 - j) * DH_IL_DEPTH;
  uint8_t out = in;
  if (length) {
    out = r->cells[j][r->cell_pos[j]];
    r->cells[j][r->cell_pos[j]] = in;
    r->cell_pos[j] = (r->cell_pos[j] + 1) % length;
  }
  int index = r->out_byte++;
  if (r->sops <= PRIME_PACKETS) return;
  r->packet[index] = out;
  if (r->trace) {
    int out_group = (group + DH_GROUP_PKTS - PRIME_PACKETS % DH_GROUP_PKTS) % DH_GROUP_PKTS;
    r->deint_queue[r->deint_tail] = out | (index == 0) << 8 | out_group << 9;
    r->deint_tail = (r->deint_tail + 1) % TRACE_QUEUE;
  }
  if (index == DH_PKT_BYTES - 1) emit_packet(r, (group + DH_GROUP_PKTS - PRIME_PACKETS % DH_GROUP_PKTS) % DH_GROUP_PKTS);
}

/* FRAME SYNC */
enum { SEARCH, VERIFY, LOCKED };

/* In trace mode the frame sync's bytes are only recorded, and the
   deinterleaver takes the design's own frame-sync bytes instead. */
static void fsync_emit(rx_t *r, uint8_t byte, int sop, int group) {
  if (!r->trace) {
    deinterleave(r, byte, sop, group);
    return;
  }
  r->fsync_queue[r->fsync_tail] = byte | sop << 8 | group << 9;
  r->fsync_tail = (r->fsync_tail + 1) % TRACE_QUEUE;
}

static int is_sync(uint8_t byte) { return byte == 0x47 || byte == 0xB8; }

static void lose_lock(rx_t *r) {
  if (r->state == LOCKED) r->counts.sync_losses++;
  r->counts.deint_lost += (uint32_t)(r->sops < PRIME_PACKETS ? r->sops : PRIME_PACKETS);
  r->state = SEARCH;
  r->flywheel = -1;
  r->confirmed = 0;
  r->sending = 0;
  r->sops = 0;
  r->lock_sync = -1;
}

/* Flywheel at a candidate or checked sync byte; checked bytes advance it first. */
static void flywheel_step(rx_t *r, uint8_t byte, int checked) {
  if (checked && r->flywheel >= 0) r->flywheel = (r->flywheel + 1) % DH_GROUP_PKTS;
  if (r->confirmed) return;
  if (r->flywheel >= 0 && checked && r->flywheel == 0) {
    if (byte == 0xB8)
      r->confirmed = 1;
    else
      r->flywheel = -1;
    return;
  }
  if (byte == 0xB8) r->flywheel = 0;
}

static void sync_byte(rx_t *r, uint8_t byte) {
  int hit = is_sync(byte);
  r->sync_count++;
  flywheel_step(r, byte, 1);
  if (r->state == VERIFY) {
    if (!hit) {
      lose_lock(r);
      return;
    }
    if (++r->hits >= r->cfg.sync_hits) {
      r->state = LOCKED;
      r->lock_sync = r->sync_count;
    }
  } else {
    r->misses = hit ? 0 : r->misses + 1;
    if (r->misses >= (r->cfg.sync_misses ? r->cfg.sync_misses : 1)) {
      lose_lock(r);
      return;
    }
  }
  r->bits_to_check = PKT_BITS;
}

/* The packet that opens the output is group position 0, so the lock packet's
   position follows from the sync positions between the two. */
static void start_sending(rx_t *r) {
  if (!r->sending && r->lock_sync >= 0) {
    r->lock_group = (int)(((r->lock_sync - r->sync_count) % DH_GROUP_PKTS + DH_GROUP_PKTS) % DH_GROUP_PKTS);
    r->lock_sync = -1;
    r->locks++;
  }
  r->sending = 1;
}

void dh_rx_push_bits(int chan, int bits, int nbits) {
  rx_t *r = &rx[chan];
  int emitted = 0;
  for (int k = nbits - 1; k >= 0; k--) {
    r->history = (uint8_t)((r->history << 1) | ((bits >> k) & 1));

    if (r->state == SEARCH) {
      if (!is_sync(r->history)) continue;
      r->state = VERIFY;
      r->hits = 0;
      r->misses = 0;
      r->flywheel = -1;
      r->confirmed = 0;
      flywheel_step(r, r->history, 0);
      r->bits_to_check = PKT_BITS;
      r->sync_count++;
      if (r->cfg.sync_hits == 0) {
        r->state = LOCKED;
        r->lock_sync = r->sync_count;
      }
      if (r->state == LOCKED && r->confirmed && r->flywheel == 0) start_sending(r);
      if (r->sending) {
        r->byte_bits = 0;
        fsync_emit(r, r->history, 1, r->flywheel);
        emitted++;
      }
      continue;
    }

    if (--r->bits_to_check == 0) {
      uint8_t byte = r->history;
      sync_byte(r, byte);
      if (r->state == LOCKED && r->confirmed && r->flywheel == 0) start_sending(r);
      if (r->sending) {
        r->byte_bits = 0;
        fsync_emit(r, byte, 1, r->flywheel);
        emitted++;
      }
      continue;
    }
    if (r->sending && ++r->byte_bits == 8) {
      r->byte_bits = 0;
      fsync_emit(r, r->history, 0, r->flywheel);
      emitted++;
    }
  }
  if (emitted > 1) r->counts.double_bytes++;
}

/* BACK-END TRACES */
static void trace_restart(rx_t *r, int epoch) {
  r->state = SEARCH;
  r->lock_sync = -1;
  r->lock_group = -1;
  r->history = 0;
  r->flywheel = -1;
  r->confirmed = 0;
  r->sending = 0;
  r->sops = 0;
  r->fsync_head = r->fsync_tail = 0;
  r->deint_head = r->deint_tail = 0;
  r->trace_epoch = epoch;
}

void dh_trace_symbol(int chan, int epoch, int bits, int nbits) {
  rx_t *r = &rx[chan];
  r->trace = 1;
  if (epoch != r->trace_epoch) trace_restart(r, epoch);
  dh_rx_push_bits(chan, bits, nbits);
}

static int trace_compare(rx_t *r, int *queue, int *head, int tail, int seen, const char *what, int chan) {
  if (*head == tail) {
    if (r->trace_errors++ < 5) printf("trace %s channel %d: byte %03x from the design, none from the model\n", what, chan, seen);
    return 0;
  }
  int expected = queue[*head];
  *head = (*head + 1) % TRACE_QUEUE;
  /* the group index is only compared on sync bytes */
  int mask = (expected & 0x100) ? 0xFFF : 0x1FF;
  if ((seen & mask) != (expected & mask)) {
    if (r->trace_errors++ < 5)
      printf("trace %s channel %d: data %02x sop %d group %d, model %02x sop %d group %d\n", what, chan, seen & 0xFF,
             (seen >> 8) & 1, seen >> 9, expected & 0xFF, (expected >> 8) & 1, expected >> 9);
    return 0;
  }
  return 1;
}

/* A frame-sync byte of the design: compared, then fed to the model's deinterleaver. */
int dh_trace_fsync_byte(int chan, int epoch, int data, int sop, int group) {
  rx_t *r = &rx[chan];
  if (!r->trace || epoch != r->trace_epoch) return 1;
  int seen = data | sop << 8 | group << 9;
  int ok = trace_compare(r, r->fsync_queue, &r->fsync_head, r->fsync_tail, seen, "fsync", chan);
  r->fsync_checked++;
  deinterleave(r, (uint8_t)data, sop, group);
  return ok;
}

int dh_trace_deint_byte(int chan, int epoch, int data, int sop, int group) {
  rx_t *r = &rx[chan];
  if (!r->trace || epoch != r->trace_epoch) return 1;
  int ok = trace_compare(r, r->deint_queue, &r->deint_head, r->deint_tail, data | sop << 8 | group << 9, "deint", chan);
  r->deint_checked++;
  return ok;
}

int dh_trace_back_report(void) {
  int failed = 0;
  for (int c = 0; c < DH_MAX_CHANNELS; c++) {
    rx_t *r = &rx[c];
    if (!r->trace) continue;
    printf("trace back end channel %d: %ld frame-sync bytes, %ld deinterleaver bytes, %ld differ\n", c, r->fsync_checked,
           r->deint_checked, r->trace_errors);
    failed += r->trace_errors != 0;
  }
  return failed;
}
