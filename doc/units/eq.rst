Equalizer and slicer
====================

The equalizer (``dh_eq``) is a fractionally spaced filter of 32 complex taps
per channel at T/2 with an optional decision-feedback section, followed by
the slicer and the adaptation errors. It takes the matched-filter tokens and
gives one decision per symbol to the demapper and one carrier phase error
per symbol to the mailbox at the derotator.

All channels share one set of arithmetic. A symbol is computed in a sweep of
six cycles: 16 filter lanes and 16 tap-update lanes each form one real
product per cycle, and the three products of a complex multiplication are
spread over three cycles, so a sweep covers 16 taps in cycles 0 to 2 and the
other 16 in cycles 3 to 5. The decision and the error of a symbol stay
inside the stage and reach the feedback taps and the tap update directly.

Normal operation
----------------

A symbol completes with its on-time sample (``tok.strobe = 1``). Its output
is computed from the delay line as it stood after that sample was written,
where ``line[0]`` is the on-time sample itself and ``line[k]`` the sample k
half-symbols older. Tap k multiplies ``line[k]``.

The centre tap is tap 16, which starts at one. With fresh taps the slicer
input therefore equals the on-time sample of the symbol eight symbols
earlier, exactly, in both the linear and the decision-feedback mode. This is
the ``EQ_HOLD`` path that the first end-to-end tests run.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Input sample, slicer input
     - signed 16 bit, one decision level unit is 512 LSBs (2^9)
   * - Tap in the context
     - signed 20 bit Q2.18, one is 2^18
   * - Tap at the multipliers
     - tap >> 4, signed 16 bit Q2.14
   * - Decision level
     - odd integer, signed 5 bit, -15 to 15
   * - Adaptation error
     - signed 16 bit, slicer-input LSBs
   * - Phase error ``o_perr``
     - signed 16 bit, see below

The AGC setpoint and the matched filter gain must bring the constellation
onto this scale, so that the points of every order sit at odd multiples of
512 LSBs. The slicer input has 4.3 times the 256-QAM peak level as headroom
before it saturates.

Output
~~~~~~

Every quantity below is an integer, and ``>>`` is an arithmetic shift
(rounding toward minus infinity). With w = tap >> 4 and x the regressor of
tap k, each tap contributes three products, each shifted right by 6:

- k1 = (wr * (xr + xi)) >> 6
- k2 = (xr * (wi - wr)) >> 6
- k3 = (xi * (wr + wi)) >> 6

With K1, K2, K3 the sums over the 32 taps, y = (K1 - K3, K1 + K2). The
newest feedback term (below) is added to y, and the slicer input is
``sat16(y >> 8)`` on each axis.

Decision
~~~~~~~~

On each axis the level is ``2 * (s >> 10) + 1``, clamped to the largest
level of the order (3, 5, 7, 11 and 15 for 16- to 256-QAM). The cross
constellations lack the corners in which both levels exceed a limit C
(C = 3 for 32-QAM, 7 for 128-QAM). A decision that falls there keeps the
axis whose slicer input has the larger magnitude and moves the other axis
to plus or minus C, which is the nearest valid point. The magnitudes are
compared as ``v XOR sign(v)`` (one less than ``|v|`` below zero), and a tie
keeps the real axis.

Errors
~~~~~~

With s the slicer input and d the decision:

- Decision-directed error: ``sat16(512 * d - s)``.
- Constant-modulus error: ``z = sat16(R - ((sr^2 + si^2) >> 14))`` and
  ``sat16((s * z) >> c)``, with R and c from the table below. R is 16 times
  E|a|^4 / E|a|^2 of the order in level units.
- Phase error: ``o_perr = sat16((si * dr - sr * di) >> 3)``, the imaginary
  part of s times the conjugate of d. For a small angle theta by which s
  leads d it is about 64 * \|d\|^2 * theta, positive when s is rotated
  counterclockwise from d. It is emitted for every decision in every
  equalizer mode, and the carrier loop decides whether to use it. In
  ``EQ_LMS`` an overloaded symbol (see the adaptation) gives zero.
- Phase error outside ``EQ_LMS``: the fourth-power error below, which needs
  no decision. Constant modulus leaves the carrier phase free, and a
  decision-directed error of a turning constellation pushes the carrier
  loop away. A symbol that constant modulus drops for its modulus gives
  zero.

The fourth-power error is -Im(s^4) / 4 on a coarse copy of s. The slicer
input is rounded to 8 bits by a shift q of the order, and the two factors
of the product are cut to 8 bits again:

    qr = clamp( floor((sr + 2^(q-1)) / 2^q), -127, 127 ), same for qi
    u = clamp( floor((qr^2 - qi^2) / 64), -127, 127 )
    v = clamp( floor((qr * qi) / 64), -127, 127 )
    o_perr = -(u * v)

====== == == == === ===
Order  16 32 64 128 256
====== == == == === ===
q      5  5  6  7   7
====== == == == === ===

For square QAM E s^4 is real and negative, so the mean of -Im(s^4) is
\|E s^4\| sin(4 theta) for a rotation theta. With these shifts the slope at
small theta is about 1,090 per radian per symbol at 16-, 64- and 256-QAM,
1,220 at 32-QAM and 76 at 128-QAM (E s^4 of the cross orders is -76 and
-1,220 level units, and also real). The error has four stable points 90
degrees apart, which the differential decoding of the quadrant takes up.

.. list-table::
   :header-rows: 1

   * - Order
     - Levels
     - C
     - R
     - c
     - LMS step shift
   * - 16-QAM
     - 3
     - 3
     - 211
     - 8
     - 12
   * - 32-QAM
     - 5
     - 3
     - 419
     - 9
     - 13
   * - 64-QAM
     - 7
     - 7
     - 928
     - 10
     - 14
   * - 128-QAM
     - 11
     - 7
     - 1762
     - 11
     - 15
   * - 256-QAM
     - 15
     - 15
     - 3795
     - 12
     - 16

Adaptation
----------

The tap update is delayed LMS with a fixed delay of four symbols. In the
sweep of symbol n every tap is updated with the error stored for symbol
n - 4 and the regressor of symbol n - 4, which is the delay line shifted by
eight samples. The filter of symbol n uses the taps before this update, so
symbol n + 1 sees it.

For the error e and regressor x of symbol n - 4, the three update products
are m1 = xr * (er + ei), m2 = er * (xr + xi) and m3 = ei * (xr - xi), which
give e * conj(x) = (m1 - m3, m1 - m2). With the step shift m,

``tap += (v >> m) + ((v >> (m - 1)) AND 1)``, saturated to 20 bits,

for each part v, which rounds to nearest. The step is 2^-m in level units.
The shift m comes from ``EQ_STEP``: ``lms_step`` in ``EQ_LMS`` and
``cma_step`` in ``EQ_CMA``. A field value of zero selects the built-in shift
of the order, which is the LMS step shift of the table in ``EQ_LMS`` and that
shift plus 2 in ``EQ_CMA``. Any other value (1 to 31) is the shift itself.
Both fields reset to zero (``CMA_STEP_RESET`` and ``LMS_STEP_RESET``), so the
built-in steps apply unless software writes the register. The built-in LMS
steps are about 25 times below the bound 2 / (32 E|a|^2) of plain LMS, which
leaves room for the four-symbol delay.

``loopctl.eq_mode``, ``mode.order``, ``mode.dfe`` and the two step fields
are sampled at the swap that starts the channel's slot and hold for every
symbol that completes in the slot, including a last symbol whose sweep runs
after the swap.

.. list-table::
   :header-rows: 1

   * - Mode
     - Taps
     - Error stored for the symbol
   * - ``EQ_HOLD``
     - never written
     - zero
   * - ``EQ_CMA``
     - updated, feedback taps stay unchanged
     - constant-modulus error
   * - ``EQ_LMS``
     - updated
     - decision-directed error

The unused mode code 3 acts as ``EQ_HOLD``, and the reserved order codes
act as 256-QAM. An update of the first four symbols after a start uses the
zero errors of the fresh context.

A symbol whose decision-directed error exceeds 1,024 LSBs (two levels) on
either axis is an overload. It stores a zero error in ``EQ_LMS``, so it
makes no tap update, and its phase error is zero. Inside the constellation
the error never exceeds 512 LSBs, so only a slicer input well outside the
outermost level (or deep in a missing corner of a cross constellation) is
dropped. This keeps a level step that the AGC has not yet followed from
throwing the taps and the carrier phase away. Its error power still enters
the lock detector.

In ``EQ_CMA`` a symbol is dropped from the tap update when sr^2 + si^2
exceeds M x 2^18, with M = 39, 62, 142, 227 and 539 for 16- to 256-QAM (the
largest squared modulus of the order plus two levels, squared, in level
units). The square test above would also drop the outer points of a
constellation that still turns, at every phase but a multiple of 90
degrees, and constant modulus then settled about 1 dB high on 256-QAM
(mean power 210 to 260 level units against 170, seen at the slicer input
through a probe in a scratch copy of ``make test-tb-closed``). The modulus
test passes a turning constellation at every phase and still catches a
level step.

Mode changes
~~~~~~~~~~~~

The sequencer changes ``loopctl.eq_mode`` between ``EQ_CMA`` and ``EQ_LMS``
in either direction while the channel runs. Neither switch restarts the
channel, and the forward taps carry over as they are.

- Every stored error is tagged with the mode of the slot in which it was
  made. The update of symbol n applies the error of symbol n - 4 only if its
  tag equals the mode of symbol n, and otherwise adds zero. The first four
  symbols after a switch therefore leave the taps unchanged, and no
  constant-modulus error ever drives a feedback tap.
- In ``EQ_CMA`` with ``mode.dfe`` set, the update writes zero to the feedback
  taps 24 to 31. The forward taps adapt alone in that mode, and feedback taps
  kept from an earlier ``EQ_LMS`` period would cancel the same echo a second
  time when the channel returns to ``EQ_LMS``. A return to ``EQ_LMS``
  therefore starts the feedback section from zero, as the first switch does.

Lock detector
-------------

The lock detector averages the decision error power of every symbol in
every mode, including ``EQ_CMA`` and ``EQ_HOLD``:

- The per-symbol figure is p = min(floor((er^2 + ei^2) / 16), 2^20 - 1),
  where (er, ei) is the decision-directed error ``sat16(512 * d - s)``. One
  unit of p is 2^-14 of a level squared (16 slicer LSBs squared).
- The average is kept as A = 256 times the figure, in 28 bits of the
  channel's context. Every symbol sets A = A - floor(A / 256) + p, a leaky
  average with a time constant of 256 symbols.
- A fresh context holds A = 65,535 x 256, so a channel starts as bad. On a
  clean signal the weighted figure (below) falls under the reset
  ``eq_enter`` after about 430 symbols at 256-QAM and 610 at 16-QAM.

The figure F = floor(A / 256) of the channel whose slot has just ended is
weighted by the channel's order: W = 2F for 16-, 32- and 64-QAM,
W = F + floor(F / 2) for 128-QAM and W = F for 256-QAM. The post leaves two
cycles after the drain window closes, so it includes every symbol of the
slot, and there is one post per slot. It carries the channel, the epoch that
the slot's first beat carried, ``good`` when W < ``eq_enter`` and ``bad``
when W > ``eq_exit`` (``EQ_THRESH``, sampled one cycle before the post).

Noise alone gives about the same F at every order for the same symbol error
rate, because the decision distance is 1,024 LSBs at every order. The
weights are there for the two cases that set the thresholds, which do not
scale that way: the figure that constant modulus leaves with the built-in
steps, and the figure of a constellation that rotates because the carrier
phase is not locked. ``make eq-floor`` measures both on the C model (the
echo channel of ``make test-eq-converge``, W sampled every 5,000 symbols
from symbol 10,000 to 60,000):

.. list-table::
   :header-rows: 1

   * - Order
     - W, phase locked, noiseless
     - W, phase locked, Es/N0 of SER 10^-3
     - W, rotating (3 x 10^-4 to 10^-2 rad per symbol)
   * - 16-QAM
     - 460 to 818
     - 5,676 to 6,626 (17.6 dB)
     - 9,062 to 32,056
   * - 32-QAM
     - 590 to 1,222
     - 6,040 to 6,908 (20.7 dB)
     - 10,580 to 23,322
   * - 64-QAM
     - 3,556 to 5,112
     - 9,120 to 10,776 (24.0 dB)
     - 27,016 to 81,148
   * - 128-QAM
     - 2,715 to 4,916
     - 6,759 to 8,782 (26.9 dB)
     - 16,836 to 23,354
   * - 256-QAM
     - 4,385 to 8,899
     - 6,510 to 10,013 (30.1 dB)
     - 35,549 to 142,674

The reset values are 12,288 for ``eq_enter`` and 16,384 for ``eq_exit``.
``eq_enter`` lies above every locked figure, also with the noise of a
symbol error rate of 10^-3, so constant modulus hands over at every order.
From such a figure decision-directed LMS still converges: at an Es/N0 of
26 dB the model switched 256-QAM at F = 9,520 and ended at 6,158, the noise
itself (also ``make eq-floor``). ``eq_exit`` lies below every rotating
figure of 64-, 128- and 256-QAM, so those post bad as soon as the phase is
lost. A rotating 16- or 32-QAM constellation mostly posts bad too, but when
it rotates slowly it passes close to alignment and its figure can dip below
``eq_enter`` for a while.

The MER that each threshold stands for is
10 log10(16,384 E|a|^2 w / T), with T the threshold, w the weight and
E|a|^2 the mean constellation power of the order in level units:

.. list-table::
   :header-rows: 1

   * - Order
     - E|a|^2
     - MER at ``eq_enter`` = 12,288
     - MER at ``eq_exit`` = 16,384
   * - 16-QAM
     - 10
     - 14.3 dB
     - 13.0 dB
   * - 32-QAM
     - 20
     - 17.3 dB
     - 16.0 dB
   * - 64-QAM
     - 42
     - 20.5 dB
     - 19.2 dB
   * - 128-QAM
     - 82
     - 22.1 dB
     - 20.9 dB
   * - 256-QAM
     - 170
     - 23.6 dB
     - 22.3 dB

Because the slicer is phase-sensitive, the figure of a rotating
constellation stays high in ``EQ_CMA`` until the carrier phase loop has
locked. The same post therefore serves as the carrier phase lock
indicator.

Echoes
------

On 256-QAM at 6.92 MBaud, noiseless, the equalizer must reach an MER of at
least 30 dB from blind acquisition in each echo case of ``test-tb-echo``:
the in-span profile (a -20 dB pre-echo and post-echoes of -15 and -25 dB,
within both sections' reach) in the linear and in the decision-feedback
mode, and the long profile, which adds a -15 dB post-echo 6 symbols behind
the main path, beyond the 3.5 symbols that the 24 forward taps reach in the
decision-feedback mode, so that the feedback taps must cancel it there,
while the 32 linear taps reach it in the linear mode.

Decision feedback
-----------------

With ``mode.dfe`` set, taps 0 to 23 stay feed-forward taps at T/2 on
``line[0]`` to ``line[23]``, and taps 24 to 31 become feedback taps at T on
the decisions of symbols n - 1 to n - 8, each scaled to a sample
(512 * d). They share the tap memory and the lanes. Feedback is active only
in ``EQ_LMS``. In the other modes the feedback regressors are zero, so the
output is that of the 24 feed-forward taps and the feedback taps do not
move.

Decisions are kept in a ring of 16 indexed by the symbol count modulo 16.
The decision of symbol n - 1 is made 7 cycles after the sweep of symbol n
starts when the two symbols are back to back, so its term is left out of
the lanes and added behind them. It is computed from tap 24 as read in the
sweep and from the ring, with narrow 16 by 5 bit products, and equals the
lane form exactly because 512 * d is a multiple of 64. The decision of
symbol n - 2 is in the ring one cycle before the lanes read it.

Sweep grid and latency
----------------------

Symbols of one channel are at least six cycles apart because the samples of
a channel alternate between on-time and midpoint. Symbols of two channels
are not: the last beat of one slot and the first beat of the next can both
complete a symbol, three cycles apart, while each sweep holds all lanes for
six cycles. Sweeps therefore start on a fixed grid. A symbol completed in
beat 2k or 2k + 1 of a slot starts its sweep after beat 2k + 1, and since a
pair of beats completes at most one symbol, the grid never holds two.

A sweep may start after one or two more samples of its channel have entered
the line. The stage counts them and offsets its reads, so the line is 42
samples long (32 taps, 8 for the delayed regressor, 2 of offset).

Cycles are counted from S, the first read of the sweep, which is 3 cycles
after ``i_tok_valid`` of beat 2k + 1.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - S - 1
     - symbol count read and incremented, error of symbol n - 4 read
   * - S to S + 5
     - lane reads, taps 0-15 then 16-31
   * - S + 5, S + 8
     - taps 0-15, taps 16-31 written back
   * - S + 8
     - decision of symbol n - 1 read for the newest feedback term
   * - S + 13
     - ``o_dec_valid``, decision written to the ring
   * - S + 15
     - ``o_perr_valid``
   * - S + 17
     - error, its mode tag and the error power average written to the context

The latency from the ``i_tok_valid`` of the token that completes the symbol
to ``o_dec_valid`` is 16 cycles when that token is beat 2k + 1 and 19 cycles
when it is beat 2k. ``o_perr_valid`` follows ``o_dec_valid`` by 2 cycles.
Decisions and phase errors leave in symbol order, at most one every six
cycles. The decision carries the channel and epoch of the completing token,
and the phase error carries the same pair on ``o_perr_chan`` and
``o_perr_epoch``, so the top level can drop errors of an old epoch.

The decision of one symbol reaches the output sum of the next symbol of the
same channel in exactly six cycles (output sum at S + 10, slicer at
S + 11 and S + 12, ring write at S + 13, newest feedback product and sum at
S + 14 and S + 15, which are S + 8 and S + 9 of the next sweep).

Context and RAM
---------------

The fields of ``eq_ctx_t`` from the most significant bit down:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - decision error power average
     - 28
   * - mode tags of the last 4 errors
     - 8
   * - symbol count modulo 16
     - 4
   * - errors of the last 4 symbols
     - 128
   * - decision ring, 16 entries
     - 160
   * - taps, 32 complex
     - 1,280
   * - delay line, 42 complex samples
     - 1,344
   * - total
     - 2,952

A fresh context holds zeros and tap 16 at one. The plan's estimate of about
2,200 bits is exceeded because the delayed regressor needs eight more line
samples and the update needs taps of 20 bits.

The context RAM has words of 512 bits, six per channel, in two
fakeram7_64x256 tiles (48 words at eight channels).

Drain budget
~~~~~~~~~~~~

The stage swaps contexts one cycle after the first beat of a slot arrives.
The sweep of a slot's last pair starts one cycle before that swap and reads
the retired set from its third cycle on. Its writes land in the retired set
of its own channel: taps at swap + 4 and swap + 7, the decision at
swap + 12 and the error at swap + 16. Every write goes to the working set if
its channel is the working channel and to the retired set otherwise, and an
assertion checks that the retired set is open and holds that channel.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - drain (``DRAIN_CYCLES``, one spare)
     - 17
   * - write-back
     - 6
   * - prefetch, with the read latency
     - 7
   * - total, of the 48-cycle slot
     - 30

Multipliers wider than 8 by 8
-----------------------------

.. list-table::
   :header-rows: 1

   * - Use
     - Count
     - Operands
   * - filter lanes
     - 16
     - 17 by 17
   * - tap-update lanes
     - 16
     - 17 by 17
   * - constant-modulus error and decision error power (squares, then scaling)
     - 2
     - 16 by 16
   * - total
     - 34
     -

The newest feedback term (four products) and the phase error (two) multiply
by a 5-bit level, and the fourth-power error (four) multiplies 8 by 8 bits,
so none of them is counted. The counts are read from the RTL.

The two error multipliers square the slicer input at S + 12, square the
decision error at S + 14 and scale the slicer input at S + 15. Symbols are
at least six cycles apart, so no two of these uses fall in one cycle, and
an assertion checks it.

Adder stages
~~~~~~~~~~~~

The lane sums and the output sum add four operands per stage, written as
one expression so that synthesis builds a carry-save row ahead of one
carry-propagate adder. The tap write-back adds the tap, the shifted update
and the rounding bit in one stage in the same way.

Verification
------------

``make test-eq`` runs the unit testbench (``dv/unit/eq``) in the simulator
and in Verilator (``--binary --timing --assert``) for four settings, each
from a random start state of ``dh_eq`` with assertions on, and then the step
check below. Two channels share alternating slots through the real context
store. One more simulator run takes setting 1 at eight channels, where
channels 2 to 7 cycle through the orders and alternate between linear and
decision feedback. Every decision and phase error is compared with a C model
written from this note, and at the end of every drain window the whole
retired context (taps, delay line, rings, mode tags, count and error power
average) is compared with the model's state of that channel. Every lock post
is compared with the post that the model's average gives at that point.
A run fails unless it saw good, bad and in-between posts (except setting 4,
whose full-scale noise is always bad), updates skipped after a switch and
feedback taps cleared in ``EQ_CMA``, and setting 4 fails without an
overloaded symbol.

.. list-table::
   :header-rows: 1

   * - Setting
     - Channel 0
     - Channel 1, then after its restart
   * - 1
     - 16-QAM, linear
     - 64-QAM with feedback, then 32-QAM linear
   * - 2
     - 256-QAM with feedback
     - 32-QAM linear, then 128-QAM with feedback
   * - 3
     - 128-QAM, linear
     - 16-QAM with feedback, then 256-QAM linear
   * - 4
     - as setting 1, with full-scale random samples
     - as setting 1, with full-scale random samples

Each run has 300 frames: ``EQ_HOLD`` for 10, ``EQ_CMA`` to frame 119,
``EQ_LMS`` to frame 149, ``EQ_CMA`` again to frame 164 and ``EQ_LMS`` after,
so both switches happen with taps and errors in flight. Settings 2 and 3
program non-zero step fields on some channels, and setting 2 moves channel
1's thresholds so that its posts pass through all three outcomes. Setting 4
programs a step shift of 2 on every channel, because its overloaded symbols
make no update and only a large step still saturates the taps. Setting 4 must drive the slicer input and some taps into
saturation. Slots carry 7 or 8 symbols at random, and every third frame the
second-last channel ends its slot with an on-time sample in beat 15 while
the last channel starts with one in beat 0. Channel 0 is restarted in frame
180 and channel 1, with a new mode, in frame 230, each from inside its own
slot. The equalizer mode of a channel is set to a random value in beat 3 of
its own slot and back to the scheduled one before its next slot. In frame 60
the block is reset in the middle of channel 1's slot, and the first beat of
channel 0 follows in the first cycle out of reset. A watchdog fails the run
after 2,000 cycles without a decision.

``make test-eq-converge`` runs the C model alone, 20,000 symbols of
``EQ_CMA`` and then 30,000 of ``EQ_LMS`` on a noiseless signal with a 15%
echo, and requires a decision error power at or below -40 dB of one level
squared over the last 5,000 symbols for every order, linear and with
feedback. Because the RTL matches the model bit for bit, this is the check
of the step sizes.

``make eq-floor`` runs the C model in ``EQ_CMA`` on the same echo, locked,
with noise and rotating, and prints the weighted lock figures quoted for the
thresholds. It
checks nothing and is not part of ``make test``.

``make mutant-eq`` plants one fault in a copy under ``build/eq`` (every
error write goes to the working set) and passes only if the testbench
fails.

Known limitations
-----------------

- Tokens of an old epoch are not dropped in the stage. They are processed
  and their decisions carry the old epoch for the demapper to discard. A
  restart that reaches the context store while the channel's context sits
  in the shadow set makes the coming slot fresh, and samples of that slot
  that left the scheduler before the restart then enter the fresh context.
  At the top level the epoch gate ahead of the stage drops those samples
  with their on-time flag, but a symbol whose on-time sample arrived before
  the restart can still be computed on the fresh context. Such a decision
  leaves with the old epoch, and its slicer input and decision are not
  specified. Its tap update is zero, because the fresh delay line is zero.
- The stage relies on the samples of a channel alternating between on-time
  and midpoint. An assertion checks this within a slot, not across slots.
- The testbench pulses a restart only inside the channel's own slot.
- A slowly rotating 16- or 32-QAM constellation can post good for a while
  at the reset thresholds (see the lock detector).
- The thresholds come from the C model. They have not been run at the top
  level with the sequencer driving the mode switches.
- One top-level run outside the repository held 256-QAM at 6.92 MBaud and
  +4,000 ppm in ``EQ_CMA`` from the centre-tap start. The lock figure fell
  below 12,288 within 7,100 symbols with the timing loop alone, within
  21,000 symbols with the carrier phase loop also closed and no carrier
  offset, and within 35,000 symbols at a residual carrier offset of about
  2 x 10^-4 of the symbol rate. At about 4 x 10^-4 the phase loop did not
  pull in within 43,000 symbols and the figure stayed between 17,000 and
  41,000.
