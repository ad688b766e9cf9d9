#!/usr/bin/env python3
"""Floating-point model of the timing NCO and decimating Farrow interpolator, and the unit test vectors."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "scripts" / "farrow"))
import farrow  # noqa: E402

NUM_CHANNELS = 2
SLOT_BEATS = 16
ONE = 1 << 24
PEND_MAX = (1 << 27) - 1
PEND_MIN = -(1 << 27)
HALF_TAPS = farrow.LENGTH // 2
# Interpolants from 1 - L/2 up to FIRST_OUTPUT - 1 are formed and dropped.
FIRST_OUTPUT = -4
FIRST_WRAP = 1 - HALF_TAPS
WARMUP = FIRST_OUTPUT - FIRST_WRAP
FULL_SCALE = 32768.0

RESTART_BEAT = 5

# Closed loop: symbols with signal per channel, and noise samples ahead of channel 1's signal.
# The noise covers more than one lock window of 8,192 symbols at 4.6 samples per symbol.
LOOP_SYMBOLS = 20000
LOOP_NOISE = 56000

METRIC_NONE = 0
METRIC_INBAND = 1
METRIC_REJECT = 2

PROTOTYPE = farrow.prototype_float()


def ratio_word(sps):
    return int(2.0 / sps * ONE)


def sat_pend(value):
    return max(PEND_MIN, min(PEND_MAX, value))


class Channel:
    def __init__(self, ratio, enable=False):
        self.ratio = ratio
        self.enable = enable
        self.beats = []  # (valid, re, im)
        self.posts = {}  # slot index -> list of (prop, integ, same_cycle)
        self.restart_slot = -1  # restarted at beat RESTART_BEAT of the slot before
        self.metric = METRIC_NONE
        self.freq = 0.0  # tone, cycles per input sample
        self.amp = 0.0

    def post(self, slot, prop, integ, same_cycle=False):
        assert -(1 << 23) <= prop < (1 << 23) and -(1 << 23) <= integ < (1 << 23)
        self.posts.setdefault(slot, []).append((prop, integ, same_cycle))


def run_nco(chan):
    """Per beat: (valid, tau after the sample, emit, strobe, clamp, segment), following the NCO rules.

    A restart clears the mailbox at once, and the channel's next slot starts a
    new segment from the reset context, with tau counted from zero again.
    """
    phase = 0
    tau = 0
    pending = 0
    on_time = FIRST_WRAP % 2 == 0
    warm = WARMUP
    prop_sum = 0
    integ = 0
    segment = 0
    rows = []
    for beat, (valid, _re, _im) in enumerate(chan.beats):
        slot, offset = divmod(beat, SLOT_BEATS)
        if slot == chan.restart_slot - 1 and offset == RESTART_BEAT:
            prop_sum = 0
            integ = 0
        if slot == chan.restart_slot and offset == 0:
            phase = tau = pending = 0
            on_time = FIRST_WRAP % 2 == 0
            warm = WARMUP
            segment += 1
        if offset == 0:
            take = prop_sum if chan.enable else 0
            prop_sum = 0
            cw_raw = chan.ratio + (integ if chan.enable else 0)
            cw = min(max(cw_raw, 0), ONE)
            cw_clip = cw != cw_raw
            pending = sat_pend(pending + take)
            # posts in the slot's swap cycle belong to the next slot
            for prop, value, same_cycle in chan.posts.get(slot, []):
                if same_cycle:
                    prop_sum = sat_pend(prop_sum + prop)
                    integ = value
        if not valid:
            rows.append((False, tau, False, False, False, segment))
        else:
            total = cw + pending
            adv = min(max(total, 0), ONE)
            clamp = cw_clip or adv != total
            pending = total - adv
            phase += adv
            tau += adv
            wrap = phase >= ONE
            phase -= ONE if wrap else 0
            emit = wrap and warm == 0
            rows.append((True, tau, emit, emit and on_time, clamp, segment))
            if wrap:
                on_time = not on_time
                warm = max(warm - 1, 0)
        if offset == SLOT_BEATS - 1:
            for prop, value, same_cycle in chan.posts.get(slot + 1, []):
                if not same_cycle:
                    prop_sum = sat_pend(prop_sum + prop)
                    integ = value
    return rows


def model(chan):
    """Expected output per beat: emit, strobe, clamp, re, im (full scale 1.0), input samples summed."""
    rows = run_nco(chan)
    gain = chan.ratio / ONE
    taus = np.array([r[1] for r in rows if r[0]], dtype=float) / ONE
    segments = np.array([r[5] for r in rows if r[0]])
    xs = np.array([complex(b[1], b[2]) for b in chan.beats if b[0]]) / FULL_SCALE
    out = []
    for valid, tau, emit, strobe, clamp, segment in rows:
        value = 0j
        count = 0
        if emit:
            # the sample that ends interval n emits output n - L/2
            k = (tau // ONE) - HALF_TAPS
            sel = (taus > k - HALF_TAPS) & (taus <= k + HALF_TAPS) & (segments == segment)
            value = gain * np.sum(xs[sel] * PROTOTYPE(k - taus[sel]))
            count = int(np.count_nonzero(sel))
        out.append((emit, strobe, clamp, clip(value.real), clip(value.imag), count))
    return out


def tone(n, freq, amp, phase0=0.0):
    t = np.arange(n)
    return amp * np.exp(2j * np.pi * (freq * t + phase0))


def to_sample(value):
    return int(min(max(round(value * FULL_SCALE), -FULL_SCALE), FULL_SCALE - 1))


def clip(value):
    return min(max(value, -1.0), (FULL_SCALE - 1) / FULL_SCALE)


def fill(chan, signal, valid_mask=None):
    n = len(signal) if valid_mask is None else len(valid_mask)
    valid_mask = np.ones(n, dtype=bool) if valid_mask is None else valid_mask
    it = iter(signal)
    for v in valid_mask:
        if v:
            s = next(it)
            chan.beats.append((True, to_sample(s.real), to_sample(s.imag)))
        else:
            chan.beats.append((False, 0, 0))


def sweep_cases(slots):
    sps_list = [2.05, 2.3, 2.6, 3.0, 3.48, 4.0, 4.6]
    cases = []
    n = slots * SLOT_BEATS
    for i, sps0 in enumerate(sps_list):
        sps1 = sps_list[-1 - i]
        chans = []
        for c, sps in enumerate((sps0, sps1)):
            ch = Channel(ratio_word(sps))
            nyquist = sps / 2.0  # in Rs
            if c == 1 and nyquist > 1.34:
                f_rs = 1.32 + 0.5 * (min(nyquist, 2.3) - 1.32) * (i % 2)
                ch.metric = METRIC_REJECT
            else:
                f_rs = 0.69 if c == 0 else -0.5
                ch.metric = METRIC_INBAND
            ch.freq = f_rs / sps
            ch.amp = 0.5
            fill(ch, tone(n, ch.freq, ch.amp, 0.1 * i))
            chans.append(ch)
        cases.append((f"sweep_{sps0}_{sps1}", chans))
    return cases


def gap_case(slots, rng):
    n = slots * SLOT_BEATS
    ch0 = Channel(ratio_word(2 * 16 / 6.92 / 2))  # 6.92 MBaud, D = 1
    mask0 = rng.random(n) > 0.3
    sig0 = sum(tone(n, f / 2.3121, 0.15, rng.random()) for f in (-0.6, -0.2, 0.15, 0.55))
    fill(ch0, sig0, mask0)
    ch1 = Channel(ratio_word(4.6))  # 1.74 MBaud, D = 2
    mask1 = (np.arange(n) % 2) == 0
    sig1 = sum(tone(n, f / 4.6, 0.15, rng.random()) for f in (-0.65, -0.3, 0.1, 0.4))
    fill(ch1, sig1, mask1)
    # posts while the loop is open must be ignored
    for s in range(2, slots, 3):
        ch1.post(s, 3 << 20, -(1 << 22))
    return ("gaps_open_loop", [ch0, ch1])


def skip_case(slots, rng):
    n = slots * SLOT_BEATS
    ch0 = Channel(ratio_word(2.06))
    fill(ch0, tone(n, 0.3 / 2.06, 0.5))
    ch1 = Channel(ratio_word(2.05))
    fill(ch1, tone(n, -0.6 / 2.05, 0.5))
    return ("skip", [ch0, ch1])


def clamp_case(slots, rng):
    n = slots * SLOT_BEATS
    ch0 = Channel(ratio_word(2.06), enable=True)
    fill(ch0, tone(n, 0.2 / 2.06, 0.4))
    ch0.post(4, 0, ONE // 10)  # control word above 1.0
    ch0.post(10, 0, 0)
    ch1 = Channel(ratio_word(4.6), enable=True)
    fill(ch1, tone(n, -0.3 / 4.6, 0.4))
    ch1.post(5, 0, -(ONE * 48) // 100)  # control word below 0
    ch1.post(9, 0, 0)
    return ("clamp", [ch0, ch1])


def saturation_case(slots, rng):
    n = slots * SLOT_BEATS
    ch0 = Channel(ratio_word(2.06), enable=True)
    fill(ch0, tone(n, 0.35 / 2.06, 0.4))
    for s in (4, 5, 6):
        for _ in range(14):
            ch0.post(s, int(0.45 * ONE), 0)  # carried step beyond its 28 bits
    ch1 = Channel(14512292)
    sig = sum(tone(n, f / 2.3121, 0.42, rng.random()) for f in (-0.55, 0.1, 0.62))
    fill(ch1, sig)  # peaks beyond full scale at input and output
    return ("saturation", [ch0, ch1])


def phase_step_case(slots, rng):
    n = slots * SLOT_BEATS
    ch0 = Channel(14512292, enable=True)  # 0.865, 6.92 MBaud
    fill(ch0, tone(n, 0.45 / 2.3121, 0.4))
    # find the slot whose starting phase is nearest 0.95
    probe = Channel(ch0.ratio, enable=True)
    probe.beats = ch0.beats
    rows = run_nco(probe)
    best = None
    for s in range(4, slots - 8):
        start_phase = (rows[s * SLOT_BEATS - 1][1] % ONE) / ONE
        if best is None or abs(start_phase - 0.95) < abs(best[1] - 0.95):
            best = (s, start_phase)
    step_slot = best[0]
    for _ in range(7):
        ch0.post(step_slot, int(0.45 * ONE), 0)
    ch0.post(step_slot + 3, int(0.3 * ONE), 0, same_cycle=True)
    ch1 = Channel(ratio_word(3.0), enable=True)
    fill(ch1, tone(n, 0.25 / 3.0, 0.4))
    for _ in range(5):
        ch1.post(6, -int(0.45 * ONE), 0)
    ch1.post(12, int(0.45 * ONE), 0, same_cycle=True)
    return (f"phase_step_{step_slot}_{best[1]:.3f}", [ch0, ch1])


def restart_case(slots, rng):
    n = slots * SLOT_BEATS
    ch0 = Channel(14512292, enable=True)
    fill(ch0, tone(n, 0.4 / 2.3121, 0.4))
    ch0.post(6, int(0.3 * ONE), ONE // 400)
    ch0.post(16, int(0.2 * ONE), -ONE // 500)
    ch0.post(17, int(0.2 * ONE), ONE // 300, same_cycle=True)  # cleared by the restart
    ch0.restart_slot = 18
    ch0.post(18, int(0.25 * ONE), 0)  # posted after the restart, applied fresh
    ch1 = Channel(ratio_word(3.3))
    fill(ch1, tone(n, -0.55 / 3.3, 0.4))
    ch1.restart_slot = 11
    return ("restart", [ch0, ch1])


def write(cases, path):
    with open(path, "w") as f:
        f.write(f"{len(cases)}\n")
        for name, chans in cases:
            beats = len(chans[0].beats)
            f.write(f"case {name} {beats}\n")
            for ch in chans:
                posts = sum(len(v) for v in ch.posts.values())
                f.write(f"chan {ch.ratio} {int(ch.enable)} {ch.metric} {ch.freq:.12e} {ch.amp:.6f} "
                        f"{ch.restart_slot} {posts}\n")
                for slot in sorted(ch.posts):
                    for prop, integ, same in ch.posts[slot]:
                        f.write(f"post {slot} {int(same)} {prop} {integ}\n")
            for ch in chans:
                for (valid, re, im), (emit, strobe, clamp, ere, eim, count) in zip(ch.beats, model(ch)):
                    f.write(f"{int(valid)} {re} {im} {int(emit)} {int(strobe)} {int(clamp)} "
                            f"{ere:.9f} {eim:.9f} {count}\n")


def raised_cosine(t, alpha):
    t = np.asarray(t, dtype=float)
    den = 1.0 - (2.0 * alpha * t)**2
    near = np.abs(den) < 1e-9
    out = np.sinc(t) * np.cos(np.pi * alpha * t) / np.where(near, 1.0, den)
    return np.where(near, np.pi / 4.0 * np.sinc(1.0 / (2.0 * alpha)), out)


def loop_channel(sps, ppm, nsym, rng, amp=0.3, alpha=0.15, delay=0.37, noise=0):
    """QPSK with raised-cosine pulses, as the matched filter would leave it, at a clock offset.

    The first noise samples are white Gaussian noise of the same mean power, with no symbols.
    """
    symbols = amp * ((rng.integers(0, 2, nsym) * 2 - 1) + 1j * (rng.integers(0, 2, nsym) * 2 - 1))
    period = sps * (1.0 + ppm * 1e-6)  # transmit symbol period in input samples
    n = int(nsym * period) - 40
    t = np.arange(n)
    x = np.zeros(n, dtype=complex)
    for j, a in enumerate(symbols):
        centre = (j + delay) * period
        lo, hi = int(max(0, centre - 12 * sps)), int(min(n, centre + 12 * sps))
        if hi > lo:
            x[lo:hi] += a * raised_cosine((t[lo:hi] - centre) / period, alpha)
    hiss = amp * (rng.standard_normal(noise) + 1j * rng.standard_normal(noise))
    return ratio_word(sps), period, amp, np.concatenate([hiss, x])


def write_loop(path, rng):
    """Channel 0 carries a signal throughout. Channel 1 starts with noise alone, then a signal."""
    chans = [loop_channel(2 * 16 / 6.92 / 2, 4000, LOOP_SYMBOLS, rng),
             loop_channel(4.6, -4000, LOOP_SYMBOLS, rng, noise=LOOP_NOISE)]
    with open(path, "w") as f:
        for (ratio, period, amp, x), noise in zip(chans, (0, LOOP_NOISE)):
            track = noise + (len(x) - noise) // 2
            f.write(f"chan {ratio} {period:.9f} {amp:.6f} {len(x)} {noise} {track}\n")
            for v in x:
                f.write(f"{int(round(v.real * FULL_SCALE))} {int(round(v.imag * FULL_SCALE))}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--loop-out", help="closed-loop stimulus for tb_timing")
    parser.add_argument("--slots", type=int, default=48, help="slots per channel and case")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cases = sweep_cases(args.slots)
    cases.append(gap_case(args.slots, rng))
    cases.append(skip_case(args.slots, rng))
    cases.append(clamp_case(args.slots, rng))
    cases.append(phase_step_case(args.slots, rng))
    cases.append(restart_case(args.slots, rng))
    cases.append(saturation_case(args.slots, rng))
    write(cases, args.out)
    print(f"wrote {len(cases)} cases to {args.out}")
    if args.loop_out:
        write_loop(args.loop_out, rng)
        print(f"wrote the closed-loop stimulus to {args.loop_out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
