#include <string.h>

#include "dh_model.h"

#define PKT_BITS (DH_PKT_BYTES * 8)
#define DEINT_CELLS (DH_IL_DEPTH * (DH_IL_BRANCHES - 1))
#define PRIME_PACKETS (DH_IL_BRANCHES - 1)
#define OUT_QUEUE 64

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

  /* deinterleaver */
  uint8_t cells[DH_IL_BRANCHES][DEINT_CELLS];
  int cell_pos[DH_IL_BRANCHES];
  int sops;                /* sync bytes received since priming began */
  int out_byte;            /* byte index of the packet leaving */
  uint8_t packet[DH_PKT_BYTES];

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
  dh_map_load(chan, cfg->order);
}

/* Demapper order of a running channel, from its next epoch on. */
void dh_rx_retune(int chan, int order) { rx[chan].pending_order = order; }

void dh_rx_set_order(int chan, int order) {
  rx[chan].cfg.order = order;
  dh_map_load(chan, order);
}

int dh_rx_locked(int chan) { return rx[chan].state == 2; }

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
  int low = dh_map_get(chan, (b << 3) | a);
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
  if (index == DH_PKT_BYTES - 1) emit_packet(r, (group + DH_GROUP_PKTS - PRIME_PACKETS % DH_GROUP_PKTS) % DH_GROUP_PKTS);
}

/* FRAME SYNC */
enum { SEARCH, VERIFY, LOCKED };

static int is_sync(uint8_t byte) { return byte == 0x47 || byte == 0xB8; }

static void lose_lock(rx_t *r) {
  if (r->state == LOCKED) r->counts.sync_losses++;
  r->state = SEARCH;
  r->flywheel = -1;
  r->confirmed = 0;
  r->sending = 0;
  r->sops = 0;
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
  flywheel_step(r, byte, 1);
  if (r->state == VERIFY) {
    if (!hit) {
      lose_lock(r);
      return;
    }
    if (++r->hits >= r->cfg.sync_hits) r->state = LOCKED;
  } else {
    r->misses = hit ? 0 : r->misses + 1;
    if (r->misses >= (r->cfg.sync_misses ? r->cfg.sync_misses : 1)) {
      lose_lock(r);
      return;
    }
  }
  r->bits_to_check = PKT_BITS;
}

void dh_rx_push_bits(int chan, int bits, int nbits) {
  rx_t *r = &rx[chan];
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
      if (r->cfg.sync_hits == 0) r->state = LOCKED;
      if (r->state == LOCKED && r->confirmed && r->flywheel == 0) r->sending = 1;
      if (r->sending) {
        r->byte_bits = 0;
        deinterleave(r, r->history, 1, r->flywheel);
      }
      continue;
    }

    if (--r->bits_to_check == 0) {
      uint8_t byte = r->history;
      sync_byte(r, byte);
      if (r->state == LOCKED && r->confirmed && r->flywheel == 0) r->sending = 1;
      if (r->sending) {
        r->byte_bits = 0;
        deinterleave(r, byte, 1, r->flywheel);
      }
      continue;
    }
    if (r->sending && ++r->byte_bits == 8) {
      r->byte_bits = 0;
      deinterleave(r, r->history, 0, r->flywheel);
    }
  }
}
