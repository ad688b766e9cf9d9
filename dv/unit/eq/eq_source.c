#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Carrier of the testbench's channels: a frequency offset and phase steps on
   the transmitted T/2 samples, and the derotator's frequency F that the
   equalizer's offload posts move, as the derotator note gives it (mailbox
   sum saturating at 28 bits, F += sum at the slot's first beat while
   carrier_enable and carrier_track are set, F clamped to 32 bits). */

#define MAX_CHANNELS 8
#define MAILBOX_W 28

typedef struct {
  double offset;  /* cycles per T/2 sample */
  double phase;   /* cycles, of the carrier at the next sample */
  int64_t loop_freq; /* F, signed Q0.32 cycles per T/2 sample */
  double derotation; /* cycles, of the derotator at the next sample */
  int64_t mailbox;
  int count;
} carrier;

static carrier carriers[MAX_CHANNELS];

static int64_t clamp64(int64_t v, int bits) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1, lo = -((int64_t)1 << (bits - 1));
  return v > hi ? hi : (v < lo ? lo : v);
}

static int round16(double v) {
  long r = lround(v);
  return r > 32767 ? 32767 : (r < -32768 ? -32768 : (int)r);
}

/* A channel start: both phases and F are zero, the mailbox empty. */
void eqs_start(int ch, double offset) {
  memset(&carriers[ch], 0, sizeof(carriers[ch]));
  carriers[ch].offset = offset;
}

/* A restart of the channel at the derotator: F, its phase and the mailbox
   start from zero, the transmitted carrier runs on. */
void eqs_restart(int ch) {
  carrier *c = &carriers[ch];
  c->loop_freq = 0;
  c->derotation = 0;
  c->mailbox = 0;
  c->count = 0;
}

void eqs_step(int ch, double cycles) { carriers[ch].phase += cycles; }

void eqs_offset(int ch, double offset) { carriers[ch].offset = offset; }

/* One T/2 sample through the carrier and the derotator. */
void eqs_rotate(int ch, int re, int im, int *out_re, int *out_im) {
  carrier *c = &carriers[ch];
  double angle = 2 * M_PI * (c->phase - c->derotation);
  double co = cos(angle), si = sin(angle);
  *out_re = round16(re * co - im * si);
  *out_im = round16(re * si + im * co);
  c->phase = fmod(c->phase + c->offset, 1.0);
  c->derotation = fmod(c->derotation + ldexp((double)c->loop_freq, -32), 1.0);
}

void eqs_post(int ch, int foff) {
  carriers[ch].mailbox = clamp64(carriers[ch].mailbox + foff, MAILBOX_W);
  carriers[ch].count++;
}

/* First beat of a slot: the derotator reads and clears the mailbox. */
void eqs_slot(int ch, int apply) {
  carrier *c = &carriers[ch];
  if (apply && c->count != 0) c->loop_freq = clamp64(c->loop_freq + c->mailbox, 32);
  c->mailbox = 0;
  c->count = 0;
}

/* Frequency left at the equalizer input, in cycles per symbol. */
double eqs_residual(int ch) {
  return 2 * (carriers[ch].offset - ldexp((double)carriers[ch].loop_freq, -32));
}

#ifdef __cplusplus
}
#endif
