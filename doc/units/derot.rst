Derotator
=========

The derotator removes the carrier offset from each channel's T/2 samples
before the matched filter. A carrier NCO per channel keeps a 24-bit phase
and steps it once per sample. The phase indexes quarter-wave sine and cosine
tables of 256 entries each, and four 16 x 16 multipliers rotate the sample by
the negative of that phase.

The same stage closes the carrier loop. A non-data-aided frequency detector
on the derotator's own output drives the frequency integrator while the
channel acquires (``carrier_track = 0``). The slicer's decision-directed
phase error, posted to a mailbox in this stage, drives a PI filter once the
channel tracks (``carrier_track = 1``). Both act on the same phase and
frequency integrator, so the hand-over causes no phase or frequency step.
The detector also feeds the carrier frequency lock detector.

Every input token leaves at a fixed latency with ``data_valid`` and
``strobe`` unchanged. A token without a sample leaves with its data set to
zero.

NCO
---

Each channel has a phase ``theta`` (unsigned Q0.24 cycles) and a loop
frequency ``F`` (signed Q0.32 cycles per T/2 sample). Both are zero after a
channel start. At the slot's first beat the stage samples, for the slot:

- ``live.carrier_freq`` as W0 (signed Q0.24 cycles per T/2 sample),
- ``loopctl.carrier_enable`` and ``loopctl.carrier_track``,
- the QAM order of the active mode and ``tune.carrier_trk``,
- the channel's mailbox sum E and count, which it clears.

Within a slot the order of events is fixed:

1. At the first beat, whether or not it carries a sample, the phase loop
   step runs if ``carrier_enable`` and ``carrier_track`` are set and the
   count is not zero.
2. Each token with ``data_valid`` (on time or not) is rotated by the current
   ``theta``.
3. After that sample, ``theta = (theta + W) mod 2^24`` with W = W0 +
   floor(F / 2^8) when ``carrier_enable`` is set and W = W0 when it is clear.
4. After the slot's last beat the frequency loop step runs if
   ``carrier_enable`` was set and ``carrier_track`` clear for the slot.

W0 is the open-loop start value that software may program from a known
offset. With ``carrier_enable`` clear the NCO runs open loop at W0, F is
held, and the mailbox is still read and cleared at every slot, so errors
posted while the loop is open are discarded. Without loop steps, the n-th
sample of a channel (n = 0, 1, ... counted from its start) is rotated by
theta_n = (sum of W0 over the samples before it) mod 2^24, so the first
sample after a start is rotated by zero. Note that the table amplitude is
32,767, so the rotation has a gain of 0.99997.

Rotation
--------

    index = floor((theta + 2^13) / 2^14) mod 1,024, quadrant q = index[9:8], j = index[7:0]
    s = SIN_QUARTER[j] = round(32,767 sin(2 pi j / 1,024))
    c = COS_QUARTER[j] = round(32,767 cos(2 pi j / 1,024))
    (cos, sin) = (c, s), (-s, c), (-c, -s), (s, -c) for q = 0, 1, 2, 3
    y_re = sat16( floor((x_re cos + x_im sin + 2^14) / 2^15) )
    y_im = sat16( floor((x_im cos - x_re sin + 2^14) / 2^15) )

This is y = x exp(-j 2 pi theta) with the phase rounded to 1/1,024 cycle.
``rtl/derot/gen_derot_table.py`` generates ``dh_derot_table_pkg.sv``.

Accuracy against an exact rotation, from a model of the formulas above over
200,000 random phases and samples of up to 12,000 per rail:

- the rotation error is 55.0 dB under the signal (RMS),
- the largest phase error is pi / 1,024 (0.18 degree), an error vector 50.3 dB
  under the sample,
- the largest NCO spur, at a word of 0.0123 cycle per sample, is -60.2 dBc.

Both error figures leave more than 12 dB to the 38 dB MER target for
256-QAM. No make target measures them.

Frequency detector
------------------

We use the cross-product detector Im(y[n] conj(y[n-1])) on consecutive
output samples of a channel. Its mean is R(T/2) sin(2 pi f), where f is the
residual offset in cycles per T/2 sample and R(T/2), the signal's
autocorrelation at half a symbol, is about 0.63 of its power for any
roll-off in range. The S-curve is therefore monotonic up to 0.25 cycle per
sample (half the symbol rate), which covers the +-12% of the symbol rate
(+-0.06 cycle per sample) with a gain within 3% of its small-signal value.
White noise in the T/2 band adds no mean. It needs one previous sample per
channel and no filter, which is why we chose it over a band-edge detector,
whose filters at a roll-off of 0.15 would need a delay line of about 20
samples per channel. The price is self-noise, described under Limitations.

The previous output p of the channel is kept rounded to 8 bits, so both
products are 16 x 8 and neither counts as a multiplier:

    p_re = clamp( floor((y_re + 2^(q-1)) / 2^q), -127, 127 ), same for p_im
    pair = (y_im p_re - y_re p_im) x 2^s

with q and s from the QAM order of the active mode:

====== == == == === ===
Order  16 32 64 128 256
====== == == == === ===
q      6  6  7  7   8
s      2  1  1  0   0
====== == == == === ===

A pair is formed for every output sample after the first one since the
channel started, also across slots, with p taken from the channel's previous
output sample. Because the AGC holds the mean power at the order's
setpoint, the two shifts make the pair's gain the same at every order to
within 5%: about 6.8 x 10^5 per cycle per sample of offset for small
offsets (mean power S x 1,024 with the setpoints 10, 20, 42, 82, 170 x 256).
The pairs whose later sample falls in a slot are summed to S_fd, a 32-bit
value that cannot overflow in 16 beats.

Loop filter
-----------

Phase loop. The gain is ``tune.carrier_trk`` (CARRIER_GAIN_TRK). The
slicer's phase error grows with the mean constellation power, so the
mailbox sum is scaled by 2^r before the gain, with r = 4, 3, 2, 1, 0 for
16-, 32-, 64-, 128- and 256-QAM. The step at the first beat is

    E' = E x 2^r
    theta = (theta + floor(E' x KP_MANTISSA x 256 / 2^KP_SHIFT)) mod 2^24
    F = clamp(F + floor(E' x KI_MANTISSA x 256 / 2^KI_SHIFT), -2^31, 2^31 - 1)

Both steps are truncated to their field width (24 and 32 bits) before they
are added.

Frequency loop. The gain is the KI field of ``tune.carrier_acq``
(CARRIER_GAIN_ACQ). Its KP field has no effect, because the detector has no
proportional path. The step after the slot's last beat is

    F = clamp(F + floor(S_fd x KI_MANTISSA x 256 / 2^KI_SHIFT), -2^31, 2^31 - 1)

with the step truncated to 32 bits before the add, so a KI_SHIFT below 10
can wrap it for large offsets. ``theta`` is not touched, so the phase loop
takes over from the phase and frequency that the frequency loop left.

Reset gains, in the layout of the CARRIER_GAIN registers:

=================== =========== ======== =========== ======== ============
Register            KP_MANTISSA KP_SHIFT KI_MANTISSA KI_SHIFT Reset value
=================== =========== ======== =========== ======== ============
CARRIER_GAIN_ACQ    0           0        9           11       0x0B090000
CARRIER_GAIN_TRK    7           8        13          8        0x080D0807
=================== =========== ======== =========== ======== ============

The frequency loop corrects a fraction 9 x 2^-3 x 6.8 x 10^5 x N / 2^32 of
the offset per slot, with N the pairs per slot (13.8 at 6.92 MBaud), which
is 2.5 x 10^-3 per slot or a time constant of about 2,800 symbols. The time
constant in symbols does not depend on the symbol rate, because N grows
with it. The phase loop set corrects about 0.2 of a phase error per slot at
every order.

Lock detector
-------------

The lock figure A is an average of the pairs, kept per channel in the
context and updated at every pair:

    A = A + floor((pair x 16 - A) / 2^11)

A starts at zero after a channel start, and a count of pairs, saturating at
4,096, starts with it. After every slot in which ``carrier_enable`` was set
and the count has reached 4,096, the stage posts on ``o_lock`` with the
slot's channel and epoch:

- ``good`` when abs(A) < 5,440 x 16, an offset below 0.008 cycle per T/2
  sample (1.6% of the symbol rate),
- ``bad`` when abs(A) > 13,600 x 16, an offset above 0.02 cycle per sample
  (4% of the symbol rate),
- neither in between.

The average spans about 2,000 pairs, 1,000 symbols. Its noise at lock is
about 0.002 cycle per sample (one standard deviation), which sets the good
window. The detector posts in both gears, so it also reports the frequency
error left while the phase loop tracks.

Phase-error mailbox
-------------------

The slicer posts on ``i_perr_valid``, ``i_perr_chan`` and ``i_perr`` (signed
16 bits) at any time. Per channel the mailbox adds each error to a 20-bit
sum, saturating at -524,288 and 524,287, and counts the errors in a 5-bit
count, saturating at 31. The read and clear happen in the cycle in which the
slot's first token is on ``i_tok``. An error posted for the same channel in
that cycle is kept and starts the new sum, so no error is lost or counted
twice. A pulse of ``i_restart`` for the channel empties
its mailbox, and an error posted for it in that cycle is dropped.

The mailbox itself carries no epoch. At the top level the slicer's post
reaches ``i_perr_valid`` only when its epoch (``o_perr_epoch`` of the
equalizer) equals the channel's current epoch and the channel's restart is
not asserted in that cycle. Errors of symbols from before a restart, which
the slicer can post up to 21 cycles after it, are therefore dropped, and
the restarted channel starts with theta = 0 and F = 0.

Timing
------

Cycles are counted from the token's ``i_tok_valid``.

============================================== ==================================
Property                                       Value
============================================== ==================================
Latency, ``i_tok_valid`` to ``o_tok_valid``    6 cycles, every token
Phase loop step                                cycle 2 of the slot's first beat
Detector products, pair, sum, average          cycles 6, 7, 8 and 9 of each beat
Frequency loop step, context written           cycle 11 of the slot's last beat
``o_lock_valid``                               cycle 12 of the slot's last beat
NCO state after a channel start                theta = 0, F = 0, A = 0
Mailbox read and clear                         the cycle of the slot's first token at ``i_tok``
============================================== ==================================

Each stage holds at most one 16 x 16 or 16 x 8 multiply or one add of up to
32 bits, except the phase loop step, which scales and shifts the mailbox sum
in one cycle as before.

Context
-------

============= ==== =========================================
Field         Bits Content
============= ==== =========================================
``phase``     24   theta
``freq``      32   F
``prev``      16   p, the last output rounded as above
``have_prev`` 1    p is valid
``average``   31   A
``settle``    13   pairs since the start, saturating at 4,096
============= ==== =========================================

The 117-bit context is swapped through ``dh_ctx`` as one word and held in
flip-flops (936 bits at eight channels). The phase loop step and the phase
advance write the working set in cycles 2 and 3 of a beat. The detector
results of the slot's last beat reach the retired set 8 cycles after the
swap, so ``DRAIN_CYCLES`` is 9. Working copies of p, A and the count follow
the samples within the slot and are loaded from the working set at the
first beat. The mailbox (25 bits per channel) is not context.

Multipliers
-----------

Four signed 16 x 16 multipliers for the rotation, which count. The detector
adds two 16 x 8 multipliers and the loop filters scale by 4-bit mantissas,
which do not count. No make synth run was made after this change.

Measured
--------

These figures come from top-level runs that are not part of the suite, so
no make target reproduces them. One channel, noiseless, no clock offset,
CARRIER_FREQ = 0 so that the frequency loop pulls in the whole offset,
reset gains, 6.92 MBaud, D = 1, roll-off 0.15. Software starts the channel
with the timing loop, the carrier loop (``carrier_track = 0``) and constant
modulus under LOOPCTL.OVERRIDE, and switches to the tracking gears and LMS
at cycle 1,200,000 (about 21,600 symbols). Pull-in is the symbol count from
which F stays within 0.005 cycle per sample (1% of the symbol rate) of the
offset, in steps of 512 symbols. The residual is F's error over the last
1,500 symbols before the switch. MER is measured over symbols 25,000 to
43,200.

======== ====== ======= =============== ============ ============ =======
Order    Offset Pull-in First good post Residual min Residual max MER
======== ====== ======= =============== ============ ============ =======
256-QAM  +12%   18,944  6,144           +0.0026      +0.0033      21.6 dB
256-QAM  -12%   18,944  6,656           +0.0027      +0.0034      21.6 dB
64-QAM   +12%   8,192   7,168           +0.0006      +0.0007      15.2 dB
64-QAM   -12%   5,632   6,656           +0.0006      +0.0007      15.3 dB
16-QAM   +12%   6,144   8,192           -0.0009      +0.0001      43.5 dB
16-QAM   -12%   9,728   5,632           -0.0008      +0.0003      43.5 dB
======== ====== ======= =============== ============ ============ =======

The residual is in cycles per T/2 sample. Only 16-QAM reaches phase lock.
On 64- and 256-QAM the phase loop does not pull in the residual, and the
constellation keeps turning. With CARRIER_FREQ set to the exact offset and
the phase loop run from the start (``carrier_track = 1`` during constant
modulus), both orders lock and reach 45.8 and 45.9 dB. With the phase loop
run that way from an offset of 0.0002 or 0.0005 cycle per sample, 256-QAM
locked after about 14,000 symbols. It did not lock from 0.001, nor from
0.002 with twice the proportional and four or eight times the integral gain
of the reset set. No run was made at 1.74 MBaud, with a clock offset or
with noise.

Limitations
-----------

- The detector's self-noise leaves F with an error of about 0.002 cycle
  per T/2 sample (0.4% of the symbol rate, one standard deviation) at the
  reset gain. The decision-directed phase loop does not pull that in on
  256-QAM, so a channel that starts from CARRIER_FREQ = 0 does not reach
  phase lock there. A lower frequency gain halves the error only for four
  times the pull-in time. A band-edge detector would cut the self-noise by
  about six times at a roll-off of 0.15 (from a floating-point model of an
  ideal one), at the cost of its filters.
- The detector is unbiased only for a spectrum that is symmetric about the
  carrier. An echo makes it asymmetric, and the phase loop must then remove
  the bias.
- The lock windows are constants. There is no register for them.
- The unit has no committed testbench. The loops are checked at the top
  level only, with loops open against the model (``make test-tb-trace``,
  ``test-tb-mode`` and ``test-tb-derot-sat``, which see the same behaviour
  as before with ``carrier_enable`` clear).
