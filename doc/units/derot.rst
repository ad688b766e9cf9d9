Derotator
=========

The derotator removes the carrier offset from each channel's T/2 samples
before the matched filter. A carrier NCO per channel keeps a 24-bit phase
and steps it once per sample. The phase indexes quarter-wave sine and cosine
tables of 256 entries each, and four 16 x 16 multipliers rotate the sample by
the negative of that phase.

The stage also moves the loop frequency. While the channel acquires
(``carrier_track = 0``), a non-data-aided frequency detector on the
derotator's own output drives the frequency integrator F. The carrier phase
loop closes at the equalizer output (equalizer note), and once the channel
tracks (``carrier_track = 1``) and the equalizer runs LMS (at 32- and
128-QAM from the phase loop's narrow gear on), that loop hands its frequency
term to F through a mailbox in this stage, slowly enough for the
equalizer's taps to follow, so the equalizer input returns to near zero
frequency. The frequency loop is then frozen, but its detector keeps
feeding the carrier lock detector, which reports the frequency residual at
the front in every state.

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
- the QAM order of the active mode,
- the channel's mailbox sum M and count, which it clears.

Within a slot the order of events is fixed:

1. At the first beat, whether or not it carries a sample, the offload step
   ``F = clamp(F + M, -2^31, 2^31 - 1)`` runs if ``carrier_enable`` and
   ``carrier_track`` are set and the count is not zero.
2. Each token with ``data_valid`` (on time or not) is rotated by the current
   ``theta``.
3. After that sample, ``theta = (theta + W) mod 2^24`` with W = W0 +
   floor(F / 2^8) when ``carrier_enable`` is set and W = W0 when it is clear.
4. After the slot's last beat the frequency loop step runs if
   ``carrier_enable`` was set and ``carrier_track`` clear for the slot.

W0 is the open-loop start value that software may program from a known
offset. With ``carrier_enable`` clear the NCO runs open loop at W0, F is
held, and the mailbox is still read and cleared at every slot. Posts that
arrive while the loop is open or acquiring are therefore discarded. Without
loop steps, the n-th sample of a channel (n = 0, 1, ... counted from its
start) is rotated by theta_n = (sum of W0 over the samples before it) mod
2^24, so the first sample after a start is rotated by zero. Note that the
table amplitude is 32,767, so the rotation has a gain of 0.99997.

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

We use a band-edge detector on the derotator's output. A carrier offset
moves power from one edge of the spectrum, at -Rs/2, to the other, at
+Rs/2, while the flat middle of the spectrum carries no information about
it and adds only self-noise. Two filters centred on the edges, H(f - 1/4)
and H(f + 1/4) in cycles per T/2 sample with H a real lowpass, pick out the
edges, and the difference of their output powers is the error. With the
taps split by parity, the upper and lower outputs are E + jO and E - jO,
where E is the sum over the even taps and O the sum over the odd taps, so
the power difference is 4 Im(E conj(O)). Only two products per sample
remain, and both filters cost adders only.

We compared the alternatives in a floating-point model of 256-QAM at a
roll-off of 0.15, as the detector's noise per slot of 14 samples expressed
as an offset (one standard deviation, cycles per sample):

- the cross-product Im(y[n] conj(y[n-1])), which is the same detector with
  a two-tap H: 0.060,
- the 14-tap H below: 0.024,
- an ideal band-edge filter of 0.075 Rs width: 0.010.

The self-noise of the data, not the channel noise, sets these figures. The
14-tap filter cuts the variance of the frequency estimate by six against
the cross-product for a context of 13 past samples per channel.

The output y is rounded to 8 bits per rail,

    q_re = clamp( floor((y_re + 2^(a-1)) / 2^a), -127, 127 ), same for q_im

and with q[n-k] the channel's output k samples back (k = 0 the newest), also
across slots, and c the taps 1, 1, -3, -4, 5, 6, -7, -7, 6, 5, -4, -3, 1, 1
for k = 0 to 13,

    E = sum of c[k] q[n-k] over even k
    O = sum of c[k] q[n-k] over odd k
    o_re = clamp( floor((O_re + 8) / 16), -127, 127 ), same for o_im
    e = (E_im o_re - E_re o_im) x 2^b

E fits 13 bits and the products are 13 x 8, so neither counts as a
multiplier. The taps are a 14-tap lowpass of about 0.04 cycle per sample,
rounded to integers, with the signs that move it to the band edges. The past
samples start at zero after a channel start. The shifts a and b come from
the QAM order of the active mode:

====== == == == === ===
Order  16 32 64 128 256
====== == == == === ===
a      6  6  7  7   8
b      1  0  1  0   1
====== == == == === ===

Because the AGC holds the mean power at the order's setpoint, they make the
detector's gain the same at every order to within 8%: about 2.2 x 10^5 per
cycle per sample of small offset. The S-curve is monotonic up to half the
symbol rate. At 12% of the symbol rate (0.06 cycle per sample) it gives 0.73
of the small-offset gain, and it flattens out from 20%. White noise in the
T/2 band adds no mean. The outputs of the samples of a slot are summed to
S_fd, a 32-bit value that cannot overflow in 16 beats.

Frequency loop
--------------

The gain is the KI field of ``tune.carrier_acq`` (CARRIER_GAIN_ACQ). Its KP
field has no effect, because the detector has no proportional path. The
step after the slot's last beat is

    F = clamp(F + floor(S_fd x KI_MANTISSA x 1,024 / 2^(KI_SHIFT + g)), -2^31, 2^31 - 1)

with g = 3 in the fine gear (see Lock detector) and g = 0 otherwise. The
step is truncated to 32 bits before the add, so a KI_SHIFT below 8 can wrap
it for the largest detector sums. ``theta`` is not touched.

The reset gain is KI_MANTISSA 9 and KI_SHIFT 10 (CARRIER_GAIN_ACQ reset
value 0x0A090000). It corrects a fraction 9 x 2.2 x 10^5 x N / 2^32 of a
small offset per slot, with N the samples per slot (13.8 at 6.92 MBaud).
That is 6.4 x 10^-3 per slot, a time constant of about 1,100 symbols, and
an eighth of that in the fine gear (8,800 symbols). The time constant in
symbols does not depend on the symbol rate, because N grows with it.

CARRIER_GAIN_TRK is now the gain of the equalizer's decision-directed phase
loop, and the derotator does not read the field. Its reset constant is in
``dh_eq_pkg``.

Lock detector
-------------

The lock figure A is an average of the detector outputs, kept per channel in
the context and updated at every output:

    A = A + floor((e x 16 - A) / 2^11)

A starts at zero after a channel start, and a count of outputs, saturating
at 4,096, starts with it. Held outputs (see Level-step hold) neither move A
nor count. After every slot in which ``carrier_enable`` was set and the
count has reached 4,096, the stage posts on ``o_lock`` with the slot's
channel and epoch:

- ``good`` when abs(A) < 1,760 x 16, an offset below 0.008 cycle per T/2
  sample (1.6% of the symbol rate),
- ``bad`` when abs(A) > 4,400 x 16, an offset above 0.02 cycle per sample
  (4% of the symbol rate),
- neither in between.

Once the channel tracks (``carrier_track`` set for the slot) the bad
window moves out to abs(A) > 7,500 x 16, the tracking limit of about 0.04
cycle per T/2 sample (8% of the symbol rate, taking the S-curve's fall to
about 0.85 of the small-offset gain there). The band-edge loop is then open,
and the sequencer reads only this bad flag, for its CARRIER restart
(sequencer note). The limit lies above the residual of up to 5.7% of the
symbol rate that a scratch copy of ``make test-tb-echo`` without the
equalizer's frequency term left at the slicer (test plan).

A slot that had held outputs and none that were taken posts neither flag.
The average spans about 2,000 outputs, 1,000 symbols. The detector posts
whatever ``carrier_track`` is, so it also reports the frequency error left
at the front while the offload drives F.

False verdicts
~~~~~~~~~~~~~~

The rates below are a Gaussian estimate from a floating-point model of the
detector and the average (the formulas above with the 8-bit rounding,
256-QAM at the built-in setpoint, noiseless, no clock offset, the carrier
held at a fixed offset with no loop, 8 million outputs at each roll-off).
No make target runs this model. At zero offset A has a mean within 50
output units of zero and a spread of 400 units at roll-off 0.11 and 360
at 0.15, with a near-Gaussian shape (kurtosis below 0.1). A decorrelates
over about 4,096 outputs, so a verdict interval of 2,048 symbols holds
about one independent value of A. The small-offset gain is 2.37 x 10^5
per cycle per sample at 0.11 and 2.27 x 10^5 at 0.15, which puts the good
window at 0.0074 and 0.0078 cycle per sample and the bad window at 0.019.

LOCK.CARRIER rises after 8 good posts in a row and falls after 16 bad ones
(sequencer note). A fall needs abs(A) beyond 4,400 units, 11 standard
deviations at 0.11 and 12 at 0.15. A rise that falls again needs the same,
since the frequency loop goes on closing in on the offset after the rise:

============================================= ============ ===============
Case                                          Roll-off     Rate
============================================= ============ ===============
false unlock while locked (LOCK.CARRIER       0.11, 0.15   below 10^-9 per
falls)                                                     2,048 symbols
false lock (a rise that falls again before    0.11, 0.15   below 10^-9 per
LOCK.TS)                                                   acquisition
locked verdict not good (neutral post)        0.11         10^-5 per
                                                           2,048 symbols
locked verdict not good (neutral post)        0.15         10^-6 per
                                                           2,048 symbols
============================================= ============ ===============

The Gaussian tails beyond 11 standard deviations are far below the stated
bound of 10^-9, which leaves room for what the model leaves out: channel
noise, a clock offset and a timing loop still pulling in. A fall of
LOCK.CARRIER on a locked channel therefore points to a loop that moves F
away from the offset (the offload or the frequency loop), not to the
detector's noise. A neutral post ends a run of good posts and can delay a
rise, but it does not drop the lock. The rates hold for a channel without
echoes. An echo biases A (see Limitations).

The same figure selects the frequency loop's fine gear. A per-channel flag
is set at the end of a slot once the count has reached 4,096 and abs(A) <
440 x 16 (0.002 cycle per sample), and cleared at the end of a slot that
posts ``bad``. It starts clear after a channel start, and a slot that posts
neither flag because its outputs were held leaves it as it is. The wide
gear thus runs until the offset is well inside the lock window, so the slow
fine gear has little left to remove.

Level-step hold
---------------

The AGC sets ``hold`` on a channel's tokens from the first clipped or
out-of-window sample of a level step until the step has settled. The
derotator passes the flag on with the token, unchanged, and holds its
frequency detector:

- for every sample of a token with ``hold`` set,
- for the 29 samples after the last flagged token, the 16 output intervals
  over which the interpolator's prototype reaches back plus the 13 older
  samples of the detector's window.

A per-channel count in the context is set to 29 by every flagged token,
with or without a sample, and counts down by one at every sample without
the flag. A sample is held when its token is flagged or the count was not
zero. A held sample still enters the detector's window and leaves the
stage rotated as any other, but its output is left out of the slot sum
S_fd, the lock average A and the output count. After a slot whose outputs
were all held, the frequency loop therefore leaves F where it was.

Carrier-frequency mailbox
-------------------------

The equalizer's phase loop posts on ``i_foff_valid``, ``i_foff_chan`` and
``i_foff`` (signed 24 bits, an increment of F in Q0.32 cycles per T/2
sample) at any time. Per channel the mailbox adds each post to a 28-bit
sum, saturating at -2^27 and 2^27 - 1, and counts the posts in a 5-bit
count, saturating at 31. The read and clear happen in the cycle in which
the slot's first token is on ``i_tok``. A post for the same channel in that
cycle is kept and starts the new sum, so no post is lost or counted twice.
A pulse of ``i_restart`` for the channel empties its mailbox, and a post
for it in that cycle is dropped. One adder serves the post of the cycle,
since at most one arrives per cycle.

The sum is added to F at the slot's first beat when ``carrier_enable`` and
``carrier_track`` are both set (see NCO). In any other slot it is read and
discarded.

The mailbox itself carries no epoch. At the top level the equalizer's post
reaches ``i_foff_valid`` only when its epoch (``o_foff_epoch``) equals the
channel's current epoch and the channel's restart is not asserted in that
cycle. Posts from before a restart are therefore dropped, and the
restarted channel starts with theta = 0 and F = 0.

Timing
------

Cycles are counted from the token's ``i_tok_valid``.

============================================== ==================================
Property                                       Value
============================================== ==================================
Latency, ``i_tok_valid`` to ``o_tok_valid``    6 cycles, every token
Mailbox read and clear                         the cycle of the slot's first token at ``i_tok``
Offload step                                   cycle 1 of the slot's first beat
Phase advance W, table read                    cycle 2 of each beat
Phase update, quadrant                         cycle 3 of each beat
Rotation products, sums                        cycles 4 and 5 of each beat
Detector window, sums, products, output        cycles 6 to 11 of each beat
Slot sum and lock average                      cycles 12 and 13 of each beat
Frequency loop step, context written           cycle 15 of the slot's last beat
``o_lock_valid``                               cycle 16 of the slot's last beat
NCO state after a channel start                theta = 0, F = 0, A = 0, no samples held
============================================== ==================================

Each stage holds at most one 16 x 16 or 13 x 8 multiply or one add of up to
33 bits with its clamp. The exceptions are the halves of the even and odd
sums (seven 13-bit terms each, in cycle 7), the table read in cycle 2,
which follows the 10-bit rounding of the phase, and the mailbox add, which
follows an 8-to-1 select of the posted channel's sum. The derotator
synthesized alone at eight channels (``make synth TOP=dh_derot
SYNTH_LIST=rtl/derot/derot_synth.f``) met 384 MHz at the slow corner with
11 ps of estimated slack, and with 3 ps when the mapping aimed at 90% of
the period (the same with ``SYNTH_AIM=0.9``). The worst path in both runs
is the frequency loop's scaling of the slot sum by the gain mantissa. Ports
carry the budget of a third of the period from the constraints.

Context
-------

============= ==== ===========================================
Field         Bits Content
============= ==== ===========================================
``phase``     24   theta
``freq``      32   F
``line``      208  q of the last 13 outputs, newest first
``average``   27   A
``settle``    13   outputs since the start, saturating at 4,096
``fine``      1    frequency loop in the fine gear
``hold``      5    samples still held after a level step
============= ==== ===========================================

The 310-bit context is swapped through ``dh_ctx`` in two words of 256 bits
and kept in one fakeram7_64x256 macro, which holds it for eight channels in
16 words. The offload step writes the working set in cycle 1 of the first
beat and the phase advance in cycle 3 of every beat. Between those writes
the phase stays put, so the table can be read in cycle 2. The detector
results of the slot's last beat reach the retired set 12 cycles after the
swap, so ``DRAIN_CYCLES`` is 13, and write-back and prefetch end 18 cycles
after it. Working copies of the line, A, the count and the hold count follow
the samples within the slot and are loaded from the working set at the
first beat. The mailbox (33 bits per channel) is not context.

A restart that falls inside the channel's slot at this stage follows the
rule under Restart within a slot in the equalizer note: the rest of the
slot's samples carry the old epoch and are dropped at the stage's epoch
gate, and the next swap into the channel delivers the reset context.

Multipliers
-----------

Four signed 16 x 16 multipliers for the rotation, which count. The detector
adds two 13 x 8 multipliers and constant taps, and the frequency loop scales
by a 4-bit mantissa, none of which count. The unit synthesis above counts 4
multipliers wider than 8 x 8 and 2,782 flip-flops, 955 of them in the
context store.

Measured
--------

The blind-acquisition, gain-variant and single-channel runs recorded for
earlier builds closed the phase loop at the derotator and no longer
describe this build, so they are not repeated here.

Open loop:

- ``make test-tb-trace`` passes, and the derotator's outputs match the
  testbench model bit for bit on all eight channels (loops open,
  ``carrier_enable`` clear). ``make test-tb-derot-sat`` gives the same
  bit-exact match for the derotator, with 18 and 21 outputs at the two
  limits, but the run fails on the AGC's trace, whose model does not
  follow the AGC's level-step detection. Before the AGC change, with the
  equalizer ports renamed to the offload interface, both runs passed.
- ``make formal-derot-trig`` proves that the rotation factors never hold
  -32,768.

Blind acquisition was run with the equalizer's phase loop and offload, the
sequencer's lock detectors and the AGC's level-step flag of this build.
Besides the three make targets, the same runs were repeated with other
data seeds, set through a seed offset in a copy of the testbench (not a
make target). Symbols are counted from the channel's start. The front end
is the time to LOCK.EQ_DD of the first acquisition, among those that
reached it:

=========================================== ==== ======== ======== ======== ================ ============
Set                                         Runs Channels Packet   Restarts Front end,       Latest first
                                                          by 50k            median / max     packet
=========================================== ==== ======== ======== ======== ================ ============
``test-tb-closed``, ``-closed-mirror``,     3    24       24       1        8,419 / 12,558   31,875
``-pullin``
the same with five and two other data seeds 12   96       96       3        8,450 / 16,640   41,666
=========================================== ==== ======== ======== ======== ================ ============

Three of the four restarts were the sequencer's, for no timing lock within
the FREQ limit, with LOCK.CARRIER set from about 3,300 symbols. The fourth
followed an equalizer that stayed near the LMS entry threshold in FRAME.
MER at the first packet was 42.7 to 44.4 dB. A display probe of F in the
ten closed and mirror runs with other seeds showed the frequency loop
leaving F up to 0.002 cycle per sample off the offset at the hand-over, and the offload then pulling it in with a time constant of
about 1,000 symbols. From about 3,500 symbols after the hand-over F stayed
within 1.1 x 10^-5 (median of 80 channels) and 6 x 10^-4 (worst) of the
offset.

``make test-tb-agc-step`` keeps every lock bit of its four channels
through the 20 dB steps up and down, with 10 to 15 symbol errors after a
step and no uncorrectable packet. It fails only on the AGC trace against
the testbench model, which does not follow the AGC's level-step detection.

Limitations
-----------

- ``make test-tb-derot-nco`` checks the offload step against a model of
  the NCO, with offload posts through the mailbox, and the count of held
  outputs, on two channels at the tracking gear. None of these has a proof,
  and the open-loop traces do not reach them, because the model has no
  carrier loop.
- The hold count of 29 samples takes the interpolator's span as the full
  16 output intervals of its prototype. It does not follow the actual
  position of the flagged samples within that span, so it may hold a few
  samples more than needed.
- The detector's self-noise leaves F with an error of up to about 0.002
  cycle per T/2 sample when the frequency loop freezes. The phase loop at
  the equalizer output must pull in that residual.
- The detector is unbiased only for a spectrum that is symmetric about the
  carrier. An echo makes the two band edges unequal, which biases F while
  the frequency loop runs and the lock figure while the offload drives F.
  In the floating-point model of the detector (256-QAM, roll-off 0.15, one
  echo at the worst of twelve phases) an echo 3.5 T/2 samples late gives
  a bias of 3.1%, 1.8% and 1.0% of the symbol rate at -15, -20 and -25 dB,
  and one 12.1 samples late 0.7%, 0.4% and 0.25%. This is more than the
  0.4% of the symbol rate that the phase loop's wide gear pulls in alone,
  so the equalizer's frequency term takes the residual over after constant
  modulus (equalizer note). No make target runs this model. Once the
  offload has brought F to the offset, A reads the same bias, which is why
  the sequencer judges the carrier from the phase loop after the hand-over
  and reads A only against the tracking limit.
- The lock windows are constants. There is no register for them.
