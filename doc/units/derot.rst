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

While the equalizer is not yet in LMS, the slicer posts a fourth-power
phase error instead, which needs no decision and holds its sign over +-45
degrees at every order (equalizer note). Decisions of 256-QAM stay right
over only about +-3 degrees at the outer points, so a decision-directed
error of a constellation that still turns pushes the loop away. Once the
equalizer runs LMS the decision-directed error posts.

Every input token leaves at a fixed latency with ``data_valid`` and
``strobe`` unchanged. A token without a sample leaves with its data set to
zero.

NCO
---

Each channel has a phase ``theta`` (unsigned Q0.24 cycles) and a loop
frequency ``F`` (signed Q0.32 cycles per T/2 sample). Both are zero after a
channel start. At the slot's first beat the stage samples, for the slot:

- ``live.carrier_freq`` as W0 (signed Q0.24 cycles per T/2 sample),
- ``loopctl.carrier_enable`` and ``loopctl.carrier_track``, and whether
  ``loopctl.eq_mode`` is LMS,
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

Loop filter
-----------

Phase loop. The gain is ``tune.carrier_trk`` (CARRIER_GAIN_TRK). The
mailbox sum E is scaled by 2^r before the gain. With the decision-directed
error (``eq_mode`` LMS) the error grows with the mean constellation power,
so r = 4, 3, 2, 1, 0 for 16-, 32-, 64-, 128- and 256-QAM, and j = 0. In the
fourth-power gear (any other ``eq_mode``) r = 3 at every order but
128-QAM, where it is 7, and j = 3. The step at the first beat is

    E' = E x 2^r
    theta = (theta + floor(E' x KP_MANTISSA x 256 / 2^KP_SHIFT)) mod 2^24
    F = clamp(F + floor(E' x KI_MANTISSA x 256 / 2^(KI_SHIFT + j)), -2^31, 2^31 - 1)

Both steps are truncated to their field width (24 and 32 bits) before they
are added.

The fourth-power error has a slope of about 1,090 per radian per symbol
(76 at 128-QAM, 1,220 at 32-QAM), against 64 x 170 = 10,880 for the
decision-directed error of 256-QAM. With r = 3 its proportional path is
0.8 times that of the decision-directed gear, and the integral path is
lowered by a further 2^-3, because it carries the self-noise of the
fourth power on a constellation that constant modulus holds only about
24 dB above its error. The values r = 3 and j = 3 were chosen by ``make
test-tb-closed`` and ``make test-tb-closed-mirror`` on 256-QAM (Measured).
The values for the other orders follow from the slope and were not chosen
by a run.

Frequency loop. The gain is the KI field of ``tune.carrier_acq``
(CARRIER_GAIN_ACQ). Its KP field has no effect, because the detector has no
proportional path. The step after the slot's last beat is

    F = clamp(F + floor(S_fd x KI_MANTISSA x 1,024 / 2^(KI_SHIFT + g)), -2^31, 2^31 - 1)

with g = 3 in the fine gear (see Lock detector) and g = 0 otherwise. The
step is truncated to 32 bits before the add, so a KI_SHIFT below 8 can wrap
it for the largest detector sums. ``theta`` is not touched, so the phase
loop takes over from the phase and frequency that the frequency loop left.

Reset gains, in the layout of the CARRIER_GAIN registers:

=================== =========== ======== =========== ======== ============
Register            KP_MANTISSA KP_SHIFT KI_MANTISSA KI_SHIFT Reset value
=================== =========== ======== =========== ======== ============
CARRIER_GAIN_ACQ    0           0        9           10       0x0A090000
CARRIER_GAIN_TRK    7           8        13          8        0x080D0807
=================== =========== ======== =========== ======== ============

The frequency loop corrects a fraction 9 x 2.2 x 10^5 x N / 2^32 of a
small offset per slot, with N the samples per slot (13.8 at 6.92 MBaud),
which is 6.4 x 10^-3 per slot or a time constant of about 1,100 symbols,
and an eighth of that in the fine gear (8,800 symbols). The wide gear was
twice as slow before. The channel then entered the fine gear while F was
still closing in on the offset from zero, and the slow fine gear left F
between 3.5 x 10^-3 below and 4 x 10^-4 above the offset, below it on seven
of eight channels, when the phase loop took over (a probed copy of ``make
test-tb-closed``, +10%). The time constant in symbols does
not depend on the symbol rate, because N grows with it. The phase loop set
corrects about 0.2 of a phase error per slot at every order.

Lock detector
-------------

The lock figure A is an average of the detector outputs, kept per channel in
the context and updated at every output:

    A = A + floor((e x 16 - A) / 2^11)

A starts at zero after a channel start, and a count of outputs, saturating
at 4,096, starts with it. After every slot in which ``carrier_enable`` was
set and the count has reached 4,096, the stage posts on ``o_lock`` with the
slot's channel and epoch:

- ``good`` when abs(A) < 1,760 x 16, an offset below 0.008 cycle per T/2
  sample (1.6% of the symbol rate),
- ``bad`` when abs(A) > 4,400 x 16, an offset above 0.02 cycle per sample
  (4% of the symbol rate),
- neither in between.

The average spans about 2,000 outputs, 1,000 symbols. The detector posts in
both gears, so it also reports the frequency error left while the phase
loop tracks.

The same figure selects the frequency loop's fine gear. A per-channel flag
is set at the end of a slot once the count has reached 4,096 and abs(A) <
440 x 16 (0.002 cycle per sample), and cleared at the end of a slot that
posts ``bad``. It starts clear after a channel start. The wide gear thus
runs until the offset is well inside the lock window, so the slow fine gear
has little left to remove.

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
Detector window, sums, products, output        cycles 6 to 11 of each beat
Slot sum and lock average                      cycles 12 and 13 of each beat
Frequency loop step, context written           cycle 15 of the slot's last beat
``o_lock_valid``                               cycle 16 of the slot's last beat
NCO state after a channel start                theta = 0, F = 0, A = 0
Mailbox read and clear                         the cycle of the slot's first token at ``i_tok``
============================================== ==================================

Each stage holds at most one 16 x 16 or 13 x 8 multiply or one add of up to
32 bits. The exceptions are the halves of the even and odd sums (seven
13-bit terms each, in cycle 7) and the phase loop step, which scales and
shifts the mailbox sum in one cycle as before.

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
============= ==== ===========================================

The 305-bit context is swapped through ``dh_ctx`` in two words of 256 bits
and kept in one fakeram7_64x256 macro, which holds it for eight channels in
16 words. The phase loop step and the phase advance write the working set in
cycles 2 and 3 of a beat. The detector results of the slot's last beat reach
the retired set 12 cycles after the swap, so ``DRAIN_CYCLES`` is 13, and
write-back and prefetch end 18 cycles after it. Working copies of the line,
A and the count follow the samples within the slot and are loaded from the
working set at the first beat. The mailbox (25 bits per channel) is not
context.

Multipliers
-----------

Four signed 16 x 16 multipliers for the rotation, which count. The detector
adds two 13 x 8 multipliers and constant taps, and the loop filters scale by
4-bit mantissas, none of which count. No make synth run was made after this
change.

Measured
--------

Blind acquisition
~~~~~~~~~~~~~~~~~

``make test-tb-closed`` (+4,000 ppm, +10%) and ``make
test-tb-closed-mirror`` (-4,000 ppm, -10%) run eight 256-QAM channels at
6.92 MBaud from the reset values, with the sequencer driving the loops.
Both pass on the fourth-power gear. Symbols are counted from the channel's
start. Where the sequencer restarted a channel, the timing lock and EQ_DD
given are those of the second acquisition, and EQ_DD is its first rise.

========= ======= ============ =========== =========== ============ ========
Run       Channel Timing lock  EQ_DD       First       MER          Restarts
                                           packet
========= ======= ============ =========== =========== ============ ========
closed    0       8,419        11,791      20,448      44.0 dB      0
closed    1       16,639       17,232      23,715      44.0 dB      0
closed    2       16,633       17,115      23,717      43.9 dB      0
closed    3       16,627       25,743      35,141      43.8 dB      0
closed    4       16,621       18,066      23,720      43.7 dB      0
closed    5       8,426        26,250      35,141      44.0 dB      0
closed    6       36,954       39,400      46,561      43.8 dB      1
closed    7       34,724       35,317      40,038      43.8 dB      1
mirror    0       36,732       38,791      46,559      44.6 dB      1
mirror    1       16,580       17,830      23,713      44.3 dB      0
mirror    2       8,413        10,325      15,554      44.2 dB      0
mirror    3       8,407        10,576      17,189      44.4 dB      0
mirror    4       8,401        13,622      20,447      44.4 dB      0
mirror    5       36,739       38,246      44,927      44.5 dB      1
mirror    6       16,587       17,543      26,975      44.3 dB      0
mirror    7       36,727       40,146      44,936      43.7 dB      1
========= ======= ============ =========== =========== ============ ========

Every restart was the sequencer's at a time limit. Channel 7 of ``make
test-tb-closed`` had no timing lock within the FREQ limit. The other four
entered PHASE at the first window of the timing lock detector (about 8,400
symbols) and had no EQ_DD within the PHASE limit. Of the fourteen
acquisitions that entered PHASE at the first window, ten had EQ_DD within
the limit (five of the nine first acquisitions and all five second ones,
counting channel 5 of ``test-tb-closed``, which took 17,800 symbols), and
all six that entered at the second window did. The time in PHASE was otherwise 500 to 5,200 symbols, except 9,100
symbols on channel 3 of ``test-tb-closed``. The latest first packet is at
46,561 symbols, so the margin to the 50,000-symbol target is small on the
channels that need a second acquisition.

``make test-tb-pullin`` passes on seven channels of eight, with first
packets after 14,196 to 31,062 symbols and MER 44.2 to 44.9 dB. Channel 6
(16-QAM at 1.74 MBaud, -4,000 ppm, -12%) entered PHASE at 8,266 symbols,
had no EQ_DD within the limit, had timing lock again only at the second
window after its restart (44,683) and frame lock at 48,583, with no packet
before 50,000 symbols, so the run fails. ``make test-tb-slip`` passes.

We chose the shifts of the fourth-power gear and the timing loop's tracking
gains by these two runs, each variant in a copy of the tree. Channels
passing, in ``test-tb-closed`` and its mirror:

========================================================= ====== ======
Variant                                                   closed mirror
========================================================= ====== ======
r = 3, j = 0, older timing tracking gains                 7      6
r = 4, j = 0, older timing tracking gains                 2      6
r = 3, j = 3, older timing tracking gains                 7      8
r = 3, j = 3 (reset values)                               8      8
r = 3, j = 5                                              6      not run
r = 4, j = 5                                              7      not run
r = 3, j = 3, no good timing verdict in the first window  7      7
r = 3, j = 3, PHASE limit of 10,000 symbols               7      6
========================================================= ====== ======

Before the fourth-power gear the two runs passed on three channels each,
and the others stayed at 19 to 20 dB in PHASE.

Scratch runs
~~~~~~~~~~~~

These runs were made on the inner gear that the fourth-power gear
replaced, where the slicer posted the decision-directed error of its 16
inner decisions before LMS.

We watched F and the slicer input through display probes, or changed
constants, in scratch copies of ``make test-tb-closed`` and its mirror.
These are not make targets.

- Constant modulus on a turning constellation settled about 1 dB high
  (mean power 210 to 260 level units instead of 170, E|y|^4 / E|y|^2 near
  300 to 350 instead of 237). The equalizer's square overload test dropped
  the outer points at most phases. With the test on the modulus (equalizer
  note) the mean power is 140 to 177 and the ratio 217 to 255 in most
  windows of 250 symbols, rotating or not.
- F when the phase loop took over, against the offset of 0.0498 cycle per
  sample, on channels 0 to 7: +0.0006, +0.00014, -0.00004, -0.0012,
  -0.0006, -0.0014, -0.0021 and +0.00007. The slower wide gear before had
  left 3.5 x 10^-3 below to 4 x 10^-4 above, below on seven channels.
- With these F the first inner gear ((i, i + j) = (6, 6)) locked channel
  0 (from +0.0006) but not channels 2 and 7, which started within 10^-4 of
  the offset and drifted off to 0.0015 above and 0.0009 below within
  25,000 symbols. In an earlier copy one channel pulled in from 0.0009
  below in 8,000 symbols. So that loop neither pulled in reliably from a
  few 10^-4 nor stayed locked on the constant-modulus output, whose error
  vector is about 24 dB under the signal at 256-QAM. Lowering the integral
  path against the proportional path is what helped most (see Loop filter).
- Other variants, each one run of ``test-tb-closed`` on earlier builds: the
  full inner shift and one more than (6, 6) gave no locked channel, the
  frequency loop left running in its fine gear through PHASE gave one
  channel with (6, 6) and two with (6, 8), against three without it, and
  posting only decisions on the rings of (1, 1) and (3, 3) whose modulus
  matches the ring, which has no reversed part in its S curve, gave one
  channel. None was kept.
- Frequency loop gears on the final phase loop, ``test-tb-closed`` and its
  mirror together: a wide gear twice as fast again (KI_SHIFT 9, fine gear
  2^-4 of it) passed no channel of the sixteen, and the committed wide
  gear with a fine gear of 2^-2 passed three. A fine gear of 2^-4 passed
  two in ``test-tb-closed`` alone.

Earlier single-channel runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs were made on the design before the inner gear, the faster wide
gear and the equalizer's modulus test. No make target reproduces them. One
channel, noiseless, no clock offset,
CARRIER_FREQ = 0 so that the frequency loop pulls in the whole offset,
reset gains, roll-off 0.15. Software starts the channel under
LOOPCTL.OVERRIDE with the timing loop, the frequency loop
(``carrier_track = 0``) and constant modulus. At cycle 1,500,000 (about
27,000 symbols at 6.92 MBaud) it sets the tracking gears with constant
modulus, and at cycle 2,000,000 it switches the equalizer to LMS. At 1.74
MBaud (D = 2) the two steps come at cycles 6,000,000 and 8,000,000. Pull-in
is the symbol count from which F stays within 0.002 cycle per sample (0.4%
of the symbol rate) of the offset until the hand-over, in steps of 512
symbols. The residual is the range of F's error, in cycles per T/2
sample, over three 512-symbol windows that end up to 500 symbols before the
hand-over. F keeps moving in the fine gear by about 0.0003 in 500 symbols. MER is measured from symbol 40,000 on.

======= ========= ====== ======= ========== =================== =======
Order   Rate      Offset Pull-in First good Residual            MER
======= ========= ====== ======= ========== =================== =======
256-QAM 6.92 MBd  +12%   7,680   5,632      -0.0008 to -0.0004  21.7 dB
256-QAM 6.92 MBd  -12%   10,240  6,144      -0.0003 to +0.0002  21.4 dB
64-QAM  6.92 MBd  +12%   11,264  6,144      -0.0001 to 0.0000   15.3 dB
64-QAM  6.92 MBd  -12%   6,144   6,144      +0.0004 to +0.0006  15.4 dB
16-QAM  6.92 MBd  +12%   7,168   6,656      -0.0007 to -0.0004  11.6 dB
16-QAM  6.92 MBd  -12%   9,728   5,632      -0.0004 to -0.0001  44.9 dB
256-QAM 1.74 MBd  +12%   7,680   5,632      -0.0009 to -0.0007  21.6 dB
16-QAM  1.74 MBd  -12%   9,728   5,632      -0.0004 to -0.0001  8.9 dB
======= ========= ====== ======= ========== =================== =======

The frequency loop pulls in every case, at both rates, in about the same
number of symbols. The phase loop locks in one of the eight cases. A MER
near 21.6 dB (256-QAM), 15.3 dB (64-QAM) or 11.6 dB (16-QAM) is the figure
of a constellation that keeps turning: a model of the slicer on 256-QAM at
a uniformly random phase gives 19.9 dB. The phase loop's outcome varies
from run to run. An earlier build, which entered the fine gear at the lock
window (0.008) and had a 22% higher frequency gain, locked the 1.74 MBaud
16-QAM case (45.9 dB) and gave the same outcome as here in the others.

Further runs on the phase loop alone:

- With CARRIER_FREQ at the exact offset and the phase loop run from the
  start (``carrier_track = 1`` with constant modulus), 64- and 256-QAM lock
  and reach 45.8 and 45.9 dB. From an offset of 0.0002 or 0.0005 cycle per
  sample, 256-QAM locked after about 14,000 symbols. It did not lock from
  0.001, nor from 0.002 with the reset gains raised to twice the
  proportional and four times the integral gain, or to four and eight
  times.
- With CARRIER_FREQ at the exact offset, the NCO open loop during constant
  modulus and the hand-over at cycle 1,500,000, 256-QAM locked and reached
  45.9 dB.
- On 64-QAM (+12%) the fine gear had moved F from 0.00004 to 0.0003 above
  the offset in the last 400 symbols before the hand-over, and the phase
  loop then held it 0.0004 to 0.0007 above without locking. With LMS
  started 27,000 instead of 9,000 symbols after the hand-over, the phase
  loop drove F on to 0.0012 above the offset. The outcome did not change
  with a quarter of the reset integral gain, alone and together with 1.6
  times the proportional gain, nor with the frequency loop left running in
  the fine gear after the hand-over. So the decision-directed loop on the
  constant-modulus output does not pull in a few 10^-4 cycle per sample on
  64-QAM, and it can move away from the offset.

No run was made with a clock offset, with noise or with echoes, and
``make test-tb-closed`` was not rerun on this detector.

Limitations
-----------

- The fourth-power gear does not always lock from the frequency that the
  frequency loop leaves at the first window of the timing lock detector.
  Four first acquisitions of sixteen channels were restarted at the PHASE
  limit, and those channels deliver their first packet only after 44,900
  to 46,600 symbols. The cause (the carrier residual, the timing loop
  still pulling in, or both) was not found. In ``make test-tb-pullin``
  the same happened to the 16-QAM channel at 1.74 MBaud, which then missed
  the target.
- The shifts for 32- and 128-QAM were not run at all. The gear's
  self-noise grows with the order's fourth moment. In ``make
  test-tb-ser-closed`` (AWGN at the SER target, sequencer from reset) six
  channels of eight reached LOCK.TS, against one before the gear, and
  channels 3 and 4 stayed in PHASE or FRAME. In ``make test-tb-echo`` all
  four channels stayed in PHASE at about 19.7 dB, with the same figures as
  before the gear, so the phase loop there got no usable error. Neither
  cause was looked into.
- The loop delay of about 25 symbols from the derotator to the slicer and
  back through the mailbox caps the phase loop's bandwidth.
- The detector's self-noise leaves F with an error of up to about 0.002
  cycle per T/2 sample at the hand-over. Halving it takes four times the
  averaging time, so within the lock-time target it cannot be brought much
  lower with this detector.
- The detector is unbiased only for a spectrum that is symmetric about the
  carrier. An echo makes it asymmetric, and the phase loop must then remove
  the bias.
- The lock windows are constants. There is no register for them.
- The unit has no committed testbench. The loops are checked at the top
  level only, with loops open against the model (``make test-tb-trace``,
  ``test-tb-mode`` and ``test-tb-derot-sat``, which see the same behaviour
  as before with ``carrier_enable`` clear). These three, ``test-tb-two``,
  ``test-tb-regs``, ``test-tb-irq``, ``test-tb-mer-reg`` and ``test-eq``
  passed on the build of the tables above, and so did ``test-tb-slip``,
  ``test-tb-skip``, ``test-tb-los``, ``test-tb-one``, ``test-tb-all``,
  ``test-tb-mer``, ``test-tb-step``, ``test-tb-sync``, ``test-tb-group``,
  ``test-tb-loss``, ``test-tb-coef``, ``test-tb-staged``,
  ``test-tb-cadence``, ``test-tb-reset``, ``test-tb-capture``,
  ``test-tb-neighbour``, ``test-tb-counters``, the three stale-data runs,
  ``test-tb-reset-packet``, ``test-tb-restart-packet``, ``test-tb-credit``,
  ``test-tb-saturate``, ``test-tb-backpressure`` and both register-map
  runs.
- Besides ``test-tb-pullin``, eight top-level runs fail on that build.
  ``test-tb-ser`` and ``test-tb-echo`` fail with the same figures on the
  build before the fourth-power gear. ``test-tb-agc-step``,
  ``test-tb-ser-closed``, ``test-tb-ser-edge``, ``test-tb-drift``,
  ``test-tb-mode-load`` and ``test-tb-ratio-ends`` failed there too, with
  fewer channels reaching LOCK.TS in time (2 of 4, 1 of 8, 0 of 8, 1 of 4,
  2 of 7 and 0 of 4, against 4, 6, 2, 2, 6 and 3 now). In
  ``test-tb-ser-edge`` the four 64-QAM channels and two of the 256-QAM
  channels stayed in PHASE at the end. In
  ``test-tb-agc-step`` every channel now locks, and the 20 dB steps then
  cost 6 to 18 uncorrectable packets and an EQ_DD fall. In
  ``test-tb-ratio-ends`` channel 1 had LOCK.TS at 51,253 symbols.
