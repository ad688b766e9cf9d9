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
  uint32_t shift;
  long bit_count;
  uint8_t hits[PKT_BITS];
  int locked;
  int phase;               /* bit phase of the sync byte end */
  int misses;
  int byte_bits;
  int packet_byte;         /* byte index within the aligned packet */
  int group;               /* flywheel */
  int group_seen;          /* 0xB8 seen once */
  int group_confirmed;

  /* deinterleaver */
  uint8_t cells[DH_IL_BRANCHES][DEINT_CELLS];
  int cell_pos[DH_IL_BRANCHES];
  int lock_packets;        /* packets since lock */
  uint8_t packet[DH_PKT_BYTES];
  int group_tag[DH_IL_BRANCHES + 1]; /* group of the packets still in the deinterleaver */
  int started;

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
  dh_map_load(chan, cfg->order);
}

/* Demapper order of a running channel, from its next epoch on. */
void dh_rx_retune(int chan, int order) { rx[chan].pending_order = order; }

void dh_rx_set_order(int chan, int order) {
  rx[chan].cfg.order = order;
  dh_map_load(chan, order);
}

int dh_rx_locked(int chan) { return rx[chan].locked; }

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
/* Branch j delays by (11 - j) x 17 bytes; packets leave once the cells have been filled since lock. */
static void deinterleave(rx_t *r, uint8_t in, int byte_index, int group) {
  int j = byte_index % DH_IL_BRANCHES, length = (DH_IL_BRANCHES - 1 - j) * DH_IL_DEPTH;
  uint8_t out = in;
  if (length) {
    out = r->cells[j][r->cell_pos[j]];
    r->cells[j][r->cell_pos[j]] = in;
    r->cell_pos[j] = (r->cell_pos[j] + 1) % length;
  }
  r->packet[byte_index] = out;
  if (byte_index == 0) {
    memmove(r->group_tag + 1, r->group_tag, sizeof(int) * DH_IL_BRANCHES);
    r->group_tag[0] = group;
  }
  if (byte_index != DH_PKT_BYTES - 1) return;

  r->lock_packets++;
  if (r->lock_packets <= PRIME_PACKETS) return;
  int out_group = r->group_tag[PRIME_PACKETS];
  if (out_group < 0) return;
  if (!r->started && out_group != 0) return;
  r->started = 1;
  emit_packet(r, out_group);
}

/* FRAME SYNC */
static void aligned_byte(rx_t *r, uint8_t byte) {
  int index = r->packet_byte;
  int group = -1;
  if (index == 0) {
    int sync = byte == 0x47 || byte == 0xB8;
    if (!sync) {
      if (++r->misses >= r->cfg.sync_misses) {
        r->locked = 0;
        r->counts.sync_losses++;
        memset(r->hits, 0, sizeof r->hits);
        return;
      }
    } else {
      r->misses = 0;
    }

    /* group flywheel, confirmed by a second 0xB8 eight packets on */
    r->group = (r->group + 1) % DH_GROUP_PKTS;
    if (byte == 0xB8) {
      if (r->group_seen && r->group == 0) r->group_confirmed = 1;
      if (!r->group_confirmed) r->group = 0;
      r->group_seen = 1;
    }
    group = r->group_confirmed ? r->group : -1;
  }
  deinterleave(r, byte, index, group);
  r->packet_byte = (index + 1) % DH_PKT_BYTES;
}

void dh_rx_push_bits(int chan, int bits, int nbits) {
  rx_t *r = &rx[chan];
  for (int k = nbits - 1; k >= 0; k--) {
    r->shift = (r->shift << 1) | ((bits >> k) & 1);
    int phase = (int)(r->bit_count++ % PKT_BITS);
    uint8_t last = (uint8_t)r->shift;

    if (!r->locked) {
      if (last == 0x47 || last == 0xB8) {
        if (++r->hits[phase] >= r->cfg.sync_hits && r->bit_count >= 8) {
          r->locked = 1;
          r->phase = phase;
          r->misses = 0;
          r->byte_bits = 0;
          r->packet_byte = 0;
          r->group = DH_GROUP_PKTS - 1;
          r->group_seen = r->group_confirmed = 0;
          r->lock_packets = 0;
          r->started = 0;
          for (int i = 0; i <= DH_IL_BRANCHES; i++) r->group_tag[i] = -1;
          aligned_byte(r, last);
        }
      } else {
        r->hits[phase] = 0;
      }
      continue;
    }

    if (++r->byte_bits == 8) {
      r->byte_bits = 0;
      aligned_byte(r, last);
    }
  }
}
