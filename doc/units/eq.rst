Equalizer and slicer
====================

The equalizer (``dh_eq``) is a fractionally spaced filter of 32 complex
feed-forward taps per channel at T/2, followed by a phase rotator, an
optional decision-feedback section of 8 taps at T, the slicer and the
adaptation errors. The carrier phase loop closes at the rotator, symbol by
symbol, and moves its frequency term to the derotator through the carrier
frequency mailbox. The stage takes the matched-filter tokens and gives one
decision per symbol to the demapper.

All channels share one set of arithmetic. A symbol is computed in a sweep of
six cycles: 16 filter lanes and 16 tap-update lanes each form one real
product per cycle, and the three products of a complex multiplication are
spread over three cycles, so a sweep covers taps 0 to 15 in cycles 0 to 2
and taps 16 to 31 in cycles 3 to 5. The decision and the error of a symbol
stay inside the stage and reach the feedback taps, the tap update and the
phase loop directly.

For symbol n the stage computes

    z = a_n x y x exp(-j phi_n) + B

where y is the feed-forward sum, phi_n the rotator phase, a_n the slicer
gain (one except after a level step) and B the feedback sum, and the slicer
decides on z. The feed-forward taps adapt with the error
rotated back by phi_n, and the feedback taps with the error itself.

Normal operation
----------------

A symbol completes with its on-time sample (``tok.strobe = 1``). Its output
is computed from the delay line as it stood after that sample was written,
where ``line[0]`` is the on-time sample itself and ``line[k]`` the sample k
half-symbols older. Tap k multiplies ``line[k]``. Symbols of a channel are
numbered n = 0, 1, ... from its start.

The centre tap is tap 16, which starts at one. With fresh taps and a rotator
phase of zero, the slicer input equals the on-time sample of the symbol
eight symbols earlier, exactly, in both the linear and the decision-feedback
mode. This is the ``EQ_HOLD`` path that the first end-to-end tests run.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Input sample, slicer input z
     - signed 16 bit, one decision level unit is 512 LSBs (2^9)
   * - Tap in the context, feed-forward and feedback
     - signed 20 bit Q2.18, one is 2^18
   * - Tap at the multipliers
     - tap >> 4, signed 16 bit Q2.14
   * - Decision level
     - odd integer, signed 5 bit, -15 to 15
   * - Adaptation errors (rotated side and feed-forward side)
     - signed 16 bit, slicer-input LSBs
   * - Rotator phase Theta
     - unsigned 32 bit, 2^-32 cycle
   * - Phase loop frequency f
     - signed 29 bit, 2^-32 cycle per T/2 sample, within +-2^27
   * - Offload post ``o_foff``
     - signed 24 bit, 2^-32 cycle per T/2 sample (the derotator's F)

The AGC setpoint and the matched filter gain must bring the constellation
onto this scale, so that the points of every order sit at odd multiples of
512 LSBs. The slicer input has 4.3 times the 256-QAM peak level as headroom
before it saturates.

Feed-forward sum
~~~~~~~~~~~~~~~~

Every quantity below is an integer, ``>>`` is an arithmetic shift (rounding
toward minus infinity) and ``sat16`` clamps to -32,768 .. 32,767. With
w = tap >> 4 and x the regressor of tap k, each tap contributes three
products, each shifted right by 6:

- k1 = (wr * (xr + xi)) >> 6
- k2 = (xr * (wi - wr)) >> 6
- k3 = (xi * (wr + wi)) >> 6

With K1, K2, K3 the sums over the 32 taps, Y = (K1 - K3, K1 + K2) and the
feed-forward output is y = sat16(Y >> 8) on each axis. All 32 taps are
feed-forward taps on ``line[0]`` to ``line[31]`` in both the linear and the
decision-feedback mode.

Rotator
~~~~~~~

The rotator uses the derotator's quarter-wave tables (``dh_derot_table_pkg``,
256 entries of round(32,767 sin(2 pi j / 1,024)) and of the cosine). Symbol
n is rotated by the table index i_n (0 to 1,023) that the phase loop stored
for it (see Phase loop):

    quadrant q = i_n[9:8], j = i_n[7:0]
    s = SIN_QUARTER[j], c = COS_QUARTER[j] for j > 0, and c = 32,768 for j = 0
    (C, S) = (c, s), (-s, c), (-c, -s), (s, -c) for q = 0, 1, 2, 3

which is 32,767 times (cos, sin) of 2 pi i_n / 1,024, except that the
table's 32,767 on the axes is taken as 32,768 (17 bits), so that a phase of
0, 90, 180 or 270 degrees rotates exactly.

Feedback sum
~~~~~~~~~~~~

In decision-feedback mode (``mode.dfe`` set), in ``EQ_LMS`` and in
``EQ_CMA`` while the feedback is kept (Mode changes), the eight feedback
taps b_1 to b_8 weigh the decisions d_{n-1} to d_{n-8} of the same
channel. With v_k = b_k >> 4 (Q2.14),

    B_re = sum over k of (v_k,re * d_{n-k},re - v_k,im * d_{n-k},im)
    B_im = sum over k of (v_k,re * d_{n-k},im + v_k,im * d_{n-k},re)

In every other case B = 0. A decision not yet made after a start reads as
zero (the fresh ring). Every product is 16 by 5 bits.

Slicer input
~~~~~~~~~~~~

The rotation takes the table entry scaled by the slicer gain a_n (see
Level steps), which is one except after a level step:

    C' = floor( (C a_n + 2^13) / 2^14 ), S' = floor( (S a_n + 2^13) / 2^14 )
    z_re = sat16( floor( (y_re C' + y_im S' + 1,024 B_re + 2^14) / 2^15 ) )
    z_im = sat16( floor( (y_im C' - y_re S' + 1,024 B_im + 2^14) / 2^15 ) )

This is a_n y exp(-j 2 pi i_n / 1,024) plus the feedback term b d scaled to
a sample (512 d), rounded once. With a_n = 2^14 (one) the scaled entry
equals the table entry, and with i_n = 0 and B = 0 the slicer input is y
exactly.

Decision
~~~~~~~~

On each axis the level is ``2 * (z >> 10) + 1``, clamped to the largest
level of the order (3, 5, 7, 11 and 15 for 16- to 256-QAM). The cross
constellations lack the corners in which both levels exceed a limit C
(C = 3 for 32-QAM, 7 for 128-QAM). A decision that falls there keeps the
axis whose slicer input has the larger magnitude and moves the other axis
to plus or minus C, which is the nearest valid point. The magnitudes are
compared as ``v XOR sign(v)`` (one less than ``|v|`` below zero), and a tie
keeps the real axis.

The decision leaves on ``o_dec`` with ``slicer_in`` = z and ``hold`` set for
a held symbol (see Level steps).

Errors
~~~~~~

With z the slicer input and d the decision, on the rotated side:

- Decision-directed error: ``e = sat16(512 * d - z)``.
- Constant-modulus error: ``g = sat16(R - ((zr^2 + zi^2) >> 14))`` and
  ``e = sat16((z * g) >> c)``, with R and c from the table below. R is 16
  times E|a|^4 / E|a|^2 of the order in level units.

The error stored for the symbol, e_rot, is the decision-directed error in
``EQ_LMS`` and the constant-modulus error in ``EQ_CMA``, and zero in
``EQ_HOLD``, for an overloaded symbol (see Adaptation) and for a held
symbol. The feed-forward error is e_rot rotated back by the same table
entry, without the slicer gain:

    e_ff,re = sat16( floor( (e_rot,re C - e_rot,im S + 2^14) / 2^15 ) )
    e_ff,im = sat16( floor( (e_rot,im C + e_rot,re S + 2^14) / 2^15 ) )

Both are stored with the mode tag of the slot.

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

Phase loop
----------

Each channel has a phase loop with a phase accumulator Theta, a frequency
term f, a gear (wide or narrow), a lock figure A, the fourth power Q of the
last symbol and a ring P of four table indices. All are zero (wide gear) in
a fresh context. The loop runs for a
symbol when ``loopctl.carrier_enable`` is set and ``eq_mode`` is ``EQ_CMA``
or ``EQ_LMS`` (sampled at the slot's swap, as ``eq_mode``).

Rotator delay
~~~~~~~~~~~~~

The update of symbol n ends by writing P[n mod 4] = index(Theta), with

    index(Theta) = floor((Theta + 2^21) / 2^22) mod 1,024

and symbol n is rotated by i_n = P[(n + 1) mod 4], which the update of
symbol n - 3 wrote. The phase that rotates symbol n therefore includes the
errors of symbols up to n - 3, exactly, whatever the spacing of the
symbols. Every symbol writes its entry, also when the loop does not run, in
which case Theta is unchanged.

Detector
~~~~~~~~

The detector works on z. In ``EQ_CMA`` it is the fourth-power error, which
needs no decision and holds its sign over +-45 degrees. The slicer input is
rounded to 8 bits by a shift q of the order, and the two factors of the
product are cut to 8 bits again by a shift p:

    qr = clamp( floor((zr + 2^(q-1)) / 2^q), -127, 127 ), same for qi
    u = clamp( floor((qr^2 - qi^2) / 2^p), -127, 127 )
    v = clamp( floor((qr * qi) / 2^p), -127, 127 )
    e4 = -(u * v)
    k4 = 4 v^2 - u^2

e4 is -Im(z^4) / 4 and k4 is -Re(z^4) on this scale. For square QAM
E s^4 is real and negative, so for a constellation turned by theta the mean
of e4 is about ``|E s^4|`` sin(4 theta) / 4 and that of k4 is ``|E s^4|`` cos(4
theta). The error has four stable points 90 degrees apart, which the
differential decoding of the quadrant takes up.

Once the loop has been handed over (Loop filter) the detector is
decision-directed:

    pd = sat16( (zi * dr - zr * di) >> 3 )

which is Im(z conj(d)) / 8, about 64 |d|^2 theta for a small angle theta
by which z leads d.

Both are scaled to about the same slope at every order, giving the loop
error E (signed, 20 bits) and the lock input K:

- ``EQ_CMA``: E = e4 x 2^a and K = k4 x 2^a (the plain fourth power), or
  at 32- and 128-QAM while the ring is on E = Ew and K = Kw (the
  ring-weighted fourth power, below). Both are taken as zero for a symbol
  that the modulus test drops (see Adaptation).
- Handed over, in ``EQ_LMS`` or in a constant-modulus spell: E = pd x
  2^r, taken as zero for an overloaded symbol. K is formed as in
  ``EQ_CMA``, so the lock figure keeps running.
- ``EQ_LMS`` before the hand-over: E and K as in ``EQ_CMA``.
- A held symbol gives E = 0, or in a level step's hold span with the
  decision-directed detector E = floor(E_m / 2^8) (Loop error mean,
  below), and its K is not used.

====== ==== ==== ==== ==== ====
Order  16   32   64   128  256
====== ==== ==== ==== ==== ====
q      5    5    6    6    7
p      6    7    6    7    6
a      0    2    0    2    0
r      4    3    2    1    0
j_w    0    1    0    1    0
j_n    0    2    0    2    0
====== ==== ==== ==== ==== ====

At the cross orders p = 7 keeps u and v of the outermost ring inside 8 bits
at every rotation. With p = 6 they clipped for rotated outer points, which
bent the frequency term's S-curve.

Plain scale at 32-QAM. While the ring is off, the plain fourth power's
mean lock input is about 1,250 at 32-QAM and 1,260 at 128-QAM (model of the
formulas, clean to -15 dB), near the 1,100 that the gear thresholds
assume. A first build with a = 3 at 32-QAM doubled it, which put the narrow
gear's threshold at about 2.2 standard deviations of a turning loop's
figure; with it the decision-feedback 32-QAM channel on the far profile of
``make test-tb-echo-orders`` did not reach LOCK.TS within 12,000 symbols of
its noise burst, and with a = 2 it did so in 722 symbols.

With the slicer input on its nominal scale the slopes of E are (model of
the formulas above, ``make eq-ring``, ``/ rad``; the cross orders with the
ring on, clean and at -20 dB of residual interference):

====== ======= =============== ======= =============== =======
Order  16      32              64      128             256
====== ======= =============== ======= =============== =======
E4     1,290   1,392 / 1,071   1,033   2,038 / 1,100   1,119
DD     10,240  10,240          10,752  10,496          10,880
====== ======= =============== ======= =============== =======

Ring weights
~~~~~~~~~~~~

The fourth moment of the cross constellations is weak (normalized about
-0.19 against -0.6 at the square orders), and the plain fourth power of
their symbols has a mean-to-spread ratio per symbol of about 0.15 at
128-QAM. Each ring of equal |s|^2 has its own mean direction of s^4, of
either sign, so at 32- and 128-QAM every symbol's fourth power is scaled
by a signed weight of its ring.

The ring is found from |q|^2 = qr^2 + qi^2, a phase-free quantity, against
the channel's own mean M of |q|^2. Bin b (0 to B - 1) holds the symbols with

    T_(b-1) x M <= 128 |q|^2 < T_b x M

(bin 0 has no lower bound and bin B - 1 no upper one), and its weight is a mantissa w_b of -7 to 7 with a right shift s_b:

    Ew = clamp( floor( e4 x w_b x 2^8 / 2^s_b ), -2^19, 2^19 - 1 )
    Kw = clamp( floor( k4 x w_b x 2^8 / 2^s_b ), -2^19, 2^19 - 1 )

The thresholds T_b lie at the mid-points between rings in units of the mean
(x 128), 4 at 32-QAM (5 bins) and 15 at 128-QAM (16 bins). The table
``dh_eq_ring_pkg`` is generated by ``rtl/eq/gen_eq_ring_table.py``: a
bin's weight is the mean of k4 over the mean of k4^2 + 16 e4^2 of the
symbols that land in it, with complex Gaussian interference at -20 dB of
the constellation's power, which is the weight of best mean-to-spread
ratio, scaled so that the mean of Kw at -20 dB is 1,100 and rounded to a
mantissa of at most 7. On clean rings it is the ring's mean direction over
its mean |s|^4. ``make eq-ring`` checks that the committed table follows
from the rule.

M is kept for the even and the odd symbols apart (M_0 and M_1, symbol n
reads and updates M_(n mod 2)), each a leaky sum

    M_i = M_i - floor(M_i / 2^10) + |q|^2

over the symbols that are not held, in every mode and also when the
modulus test drops the symbol, read as floor(M_i / 2^10). The means, the
check's fields and the two bits of the fallback hold below belong to the
phase loop state, so a restart's cut treats them as it treats Theta and f.
Keeping two
sums lets symbol n read the value that symbol n - 2 wrote, whatever the
spacing of the symbols. Every 1,024 symbols that are not held the mean just
written is compared with the one stored at the check before, R:

    settled = ``|floor(M_i / 2^10) - R|`` <= floor(R / 2^6) + floor(R / 2^7)

that is within 0.1 dB, and R takes the new mean. A held symbol clears the
count and the settled flag. The ring is on for a symbol at 32- or 128-QAM
when the flag that the previous symbol left is set and the symbol is not
held, and the plain fourth power is used otherwise. A fresh context holds
M_0 = M_1 = 5,184 x 2^10 and R = 5,184, the nominal mean |q|^2 of both
cross orders to within 1.3%, so the first check comes 1,024 symbols after a
start.

The lookup follows the scale of the slicer input through M, so the gain
after a level step and a setpoint write do not move the bins. The check is
a bound on the rate of change, not on the error of M: after a 1 dB step the
flag can return with M still about 0.25 dB from the new scale (estimated
from the time constants, not measured), inside the +-0.5 dB over which the
table stays above the plain fourth power (Model decision).

Frequency term
~~~~~~~~~~~~~~

The band-edge loop at the derotator reads the two edges of the spectrum,
which an echo tilts, so under echoes it stops several percent of the symbol
rate off (derotator note). Constant modulus converges with a frequency
offset on its input, since neither its cost nor its update changes under a
common rotation. So in ``EQ_CMA`` a decision-free frequency term after the
equalizer drives f directly and pulls in what the band-edge loop leaves.

Every symbol's fourth power is taken from the detector's u and v to 8
bits, and the turn of it from the symbol before is the frequency error:

    Q_re = clamp( floor((u^2 - 4 v^2 + 2^7) / 2^8), -127, 127 )
    Q_im = clamp( floor((4 u v + 2^7) / 2^8), -127, 127 )
    G = Q_im x Q'_re - Q_re x Q'_im

where Q' is the value stored by the channel's previous symbol. At 32- and
128-QAM Q is the ring-weighted fourth power while the ring is on,

    Q_re = clamp( floor((-Kw + 2^5) / 2^6), -127, 127 )
    Q_im = clamp( floor((-4 Ew + 2^5) / 2^6), -127, 127 )

and zero while it is off. Q is zero for a symbol that the modulus test
drops or that is held, and it is stored as zero when the loop does not run.
For a residual of Delta cycles per symbol at the rotator output the mean of
G is about ``|E Q|^2`` sin(8 pi Delta), so G keeps its sign up to 12.5% of the
symbol rate. The range of f, +-6.25% Rs at every order, sets the pull-in
range.

Slope, spread and S-curve of G (floating-point model of the formulas
above, noiseless, 400,000 symbols per order; slope per cycle per symbol
measured at 1% Rs, spread one standard deviation per symbol at that
offset, S-curve as the mean over slope times offset):

====== ======= ======= ======= ======= =======
Order  16      32      64      128     256
====== ======= ======= ======= ======= =======
slope  419     534     462     2       457
spread 66      1,212   120     7       136
at 6%  0.69    0.64    0.66    0.69    0.67
at 10% 0.24    0.22    0.23    0.28    0.24
====== ======= ======= ======= ======= =======

The gain of G is 8 / 2^(12 + j_f), with j_f = 5 at 32-QAM, 4 at 128-QAM
and 0 otherwise. At the cross orders the slope of G moves with the
residual interference far more than that of E, because it goes with the
square of the mean weighted fourth power. j_f is chosen so that the time
constant at the clean end is near that of the square orders (Bandwidths)
and the term is still 1,000 to 4,000 symbols at -20 dB.

Loop filter
~~~~~~~~~~~

The gain is a ``gain_t`` (KP_MANTISSA, KP_SHIFT, KI_MANTISSA, KI_SHIFT):
``tune.phase_wide`` in the wide gear, ``tune.phase_narrow`` in the narrow
gear, and ``tune.carrier_trk`` once handed over, with j = j_w,
j_n and 0 respectively, except that at 32- and 128-QAM the narrow gear's
trial runs with j = j_n - 2 while S is below 256 and j = j_n - 1 from there
(Narrow gear entry).

Each channel keeps a 10-bit LMS count and a hand-over flag, both read and
written when a symbol's sweep starts and both held in ``EQ_HOLD``. A fresh
context holds the count at 1,023 and the flag clear. A symbol in ``EQ_LMS``
is handed over when the flag is set or the count it reads is 1,023. It then
sets the flag and the count to 1,023, and otherwise adds one to the count.
So the first 1,023 symbols of LMS after constant modulus keep the
fourth-power detector and the gear's gains, while a channel that software
starts in LMS (``make test-tb-stale-lms``) hands over at once. The delay is
needed because many decisions are still wrong at the entry figure (23.6 dB
at 256-QAM), and a decision-directed detector taken at once can lose the
equalizer again.

A symbol in ``EQ_CMA`` stays handed over when the flag is set, the count
it reads is at least 8 and, at the first symbol of a slot, the figure
F = A_p / 2^8 is below 8,192 (half a level squared). It then takes 8 off
the count and keeps the flag. Any other symbol in ``EQ_CMA`` clears both.
So a fallback of a handed-over channel keeps the decision-directed
detector and the tracking gains for up to 127 symbols of constant modulus,
such as the fallback after a frame-lock fall, and LMS resumes handed over
if it returns within them. With the reset thresholds a fallback on bad
posts starts from F above 8,192 at every order, so it gives the hand-over
up at its first symbol. At 256-QAM the fourth
power's phase jitter makes LMS on its decisions raise F from about 100 to
several thousand before the hand-over, and a hand-over made while the
loop is several degrees off can settle on a turned constellation with F
just under ``eq_exit``, which frame sync cannot use. Of the model's
frame-lock falls (``make eq-fall``, 8 seeds, 384 falls an order, judged
3,000 to 4,000 symbols after each fall), 3 at 256-QAM on the clean channel
left F above 2,048 when every fallback returned to the fourth power, and 1
with the spell (Known limitations). Every other order had none either way.
With noise at a MER of 38 dB the counts at 256-QAM are 7 and none.

The gear is the one that the update of the channel's previous symbol
left. Offloading is on when the loop runs,
``loopctl.carrier_track`` is set and the loop is in ``EQ_LMS``, at every
order. The offload shift s is ``offload_shift`` + 3. The frequency term
runs in ``EQ_CMA`` in the wide gear. For a symbol on which the loop runs:

    dP = floor( E x KP_MANTISSA x 2^20 / 2^(KP_SHIFT + j) ) mod 2^32
    dI = clamp( floor( E x KI_MANTISSA x 2^20 / 2^(KI_SHIFT + 2 j) ), -2^28, 2^28 )
    dF = wide CMA ? clamp( floor( G x 8 x 2^20 / 2^(12 + j_f) ), -2^28, 2^28 ) : 0
    post = offloading ? clamp( floor( f / 2^s ), -2^23, 2^23 - 1 ) : 0
    f = clamp( f + dI + dF - post, -2^27, 2^27 )
    Theta = (Theta + dP + 2 f) mod 2^32

using the new f in the last line, with dI = dF = 0 while f holds after a
fallback (below). Theta advances by 2 f because one symbol
is two T/2 samples. The post leaves on ``o_foff`` (below) and is taken off f
in the same update, so the phase that the rotator and the derotator remove
together is not stepped by the hand-over. A held symbol runs the update
with its E of zero or the mean below, so Theta keeps turning and the
offload goes on. When the loop does not run, Theta, f, A and the gear are
unchanged and nothing is posted.

The four gains in radians per radian, g1 (proportional) and g2 (integral,
per symbol), follow from the slopes: g1 = KP x 2pi x slope / 2^32 and
g2 = KI x 4pi x slope / 2^32, with KP and KI the step per unit of E.

Loop error mean
~~~~~~~~~~~~~~~

On a carrier ramp the loop tracks with a steady error, whose proportional
part adds to the phase advance of every symbol and whose integral part
grows f. A hold that fed E = 0 stopped both for its 108 symbols. On the
model, with the ramp of ``test-tb-drift`` at 256-QAM, the decisions had
turned by 0.09 to 0.10 rad when such a hold ended, against 0.027 rad of
steady lag before it. Each
channel therefore keeps E_m, 28 bits signed, the mean decision-directed
error of the symbols not held:

- a symbol with the decision-directed detector that is not held sets
  E_m = E_m - floor(E_m / 2^8) + E,
- a symbol with that detector and h above zero reads E_m as the symbol
  before left it, feeds the loop E = floor(E_m / 2^8) and leaves E_m
  unchanged,
- every other symbol leaves E_m unchanged, and a self-held symbol feeds
  E = 0.

A fresh context holds E_m = 0. E_m is read in stage 17 and written with the
level detector's averages in stage 21, under the same restart rule. A
self-held symbol outside a flagged hold feeds zero, because a noise burst
self-holds the channel while E_m averages wrong decisions.

Fallback hold
~~~~~~~~~~~~~

A fallback from ``EQ_LMS`` to ``EQ_CMA`` stops the feedback taps at once,
and under a strong post-echo the decision-free detector is then too weak to
hold the frequency that LMS left. So f holds while the gear is wide after a
fallback, until the gear turns narrow again. Each channel keeps two bits,
``lms_last`` (the previous symbol ran ``EQ_LMS``) and ``frozen``. For every
symbol

    fallback = (eq_mode = EQ_CMA) and (frozen or lms_last)
    f holds (dI = dF = 0) if fallback and the gear it starts with is wide
    frozen = fallback and not (the update switched the gear to narrow)
    lms_last = (eq_mode = EQ_LMS)

Theta keeps turning at the held f and by dP. A fallback in the narrow gear
holds nothing until the figure falls to the wide gear. The re-entry time is
that of the narrow gear's entry, about 900 symbols once the phase is back
within the detector's range (Lock figure and gears). In the forced
fallbacks of ``make eq-ring-echo`` (3,000 symbols of constant modulus 5,000
symbols into LMS, 16 seeds a case) the gear never left narrow, so this time
is not measured there.

If the carrier frequency itself moved during the fallback, the held f
cannot follow it and the channel stays in the wide gear until the
sequencer restarts it. The band-edge residual check bounds that case.

Lock figure and gears
~~~~~~~~~~~~~~~~~~~~~

For a symbol on which the loop runs and that is not held,

    A = A - floor(A / 2^10) + K

a leaky average with a time constant of 1,024 symbols, kept as a signed
32-bit value (1,024 times the mean of K). Then the gear becomes narrow if
A >= 655,360 (640 x 2^10), the symbol runs with ``loopctl.carrier_track``
set and the settle count S that it reads is 511 (Narrow gear entry,
below), wide if A < 327,680 (320 x 2^10), and stays otherwise. A locked
constellation gives a mean K of about 1,100 at every order (at 32- and
128-QAM with the ring on, at -20 dB of interference, rising to 1,450 and
2,180 on clean rings) and a turning one about zero, so A reaches the entry
threshold about 900 symbols after the loop locks. The figure is signed: a
loop resting at the inverted 45-degree point has a mean K of minus that
value, so its figure is negative and reads bad. The thresholds are the
same at every order because the ring table is scaled to the same mean K at
its stated worst case. The gear changes in ``EQ_LMS`` too, but is used
there only by the lock post and by a later return to ``EQ_CMA``.

Narrow gear entry
~~~~~~~~~~~~~~~~~

The narrow gear holds only a small frequency error. Its integral takes
about a thousand symbols to pull one in, and beyond what its proportional
path holds (a few hundred units of f at 32- and 128-QAM) the phase slips
and the gear is lost again. Three rules keep its start within that.

- The band-edge loop must be open. While ``carrier_track`` is clear the
  band-edge loop still moves the derotator's frequency, in a traced 32-QAM
  acquisition of ``make test-tb-lockdet-032`` by about 5,000 units of f
  over the last 3,500 symbols of FREQ, which the narrow gear cannot follow.
  Each channel keeps a settle count S of 9 bits. A symbol on which the loop
  runs with ``carrier_track`` set adds one to S, saturating at 511, one on
  which it runs without ``carrier_track`` clears it, the switch to the
  narrow gear clears it, and a symbol on which the loop does not run leaves
  it (the trial below also holds it on held symbols). So the narrow gear starts no sooner than 511 loop symbols after the
  band-edge loop opened, which also covers the timing loop's change of
  gains at PHASE.
- The gear starts from the wide gear's mean phase advance. Every symbol on
  which the loop runs in the wide gear updates

      v = f + clamp( floor(dP / 2), -2^27, 2^27 )
      V = V + floor( (v - V) / 2^7 )

  with f as the symbol found it (before its own update) and dP its own
  proportional step. V is signed, 30 bits. Every other symbol sets V to the
  new f. The symbol that switches to the narrow gear stores
  f = clamp(V, -2^27, 2^27) after its Theta update, unless it is handed
  over to the decision-directed detector or its f is held after a fallback
  (Fallback hold). The rotator turns by dP + 2f per symbol, so V holds the
  frequency that the wide gear's proportional path carries, which the f of
  one symbol misses, and the average takes out the wide gear's jitter of f.
- The narrow gear starts with a trial. While the gear is narrow and the S
  it reads is below 511, S counts only the symbols that are not held, and
  a symbol that is not held and raises S to 511 ends the trial. During
  the trial V holds A as the switch left it, saturated to 30 bits, and at
  every other symbol of the narrow gear it is f as before. If A at the end
  of the trial is below the entry threshold (655,360) or below
  V - floor(V / 4), the gear returns to wide and S is cleared, so the wide
  gear runs another 511 symbols before the next try. During the trial the lock post and the carrier verdict are never
  good (Lock detector). At 32- and 128-QAM the trial runs two shifts wider
  (j = j_n - 2) while S is below 256 and one shift wider from there, so it
  holds and pulls in a larger start error.

The mean phase advance can still start the narrow gear too far off. At
128-QAM the wide gear runs on a ring detector whose mean-to-spread ratio is
about 0.2 per symbol at the interference that constant modulus leaves, so it
wanders by tenths of a radian and slips by a quarter turn now and then. A
slip inside the average moves V by about 4 M units of f, and a wander of
0.5 radian over it by about 1.3 M. A narrow gear that starts more than about
1.2 M off at the cross orders, or about 2 M at the square orders, cannot
pull in. Its constellation then turns slowly, the decision error figure
rises, the mean of K is near zero and A decays from its entry value to the
exit threshold in 500 to 1,300 symbols. Without the trial the gear posted
good in that time, so LOCK.CARRIER and EQ_DD took posts from a gear that was
lost later. A gear that turns keeps about 0.61 of its entry figure at the
end of the trial (e^-0.5 with a mean K near zero), while a locked gear's
figure moves toward the mean K of a locked constellation, which is at least
its wide-gear value. A fixed pass mark is not enough: with the entry
threshold alone a 128-QAM gear that entered at 1,061 passed at 664 in
``test-tb-lockdet-mixed`` at seed 3 and was lost 520 symbols later, and
with 768 a 32-QAM gear in ``test-tb-lockdet-mixed-two`` at seed 6 that
entered at 1,228 after a slip passed at 949. On the model with a FREQ
period (``carrier_track`` set from symbol 6,000, 64 seeds, 512
acquisitions an order), start errors under 1 M were never lost and those
above 1.5 M always were, and a start at the exact frequency lost 1 of 257
at 128-QAM. No make target runs this study, and its figures were measured
before the loop error mean and the AGC's step-sum thresholds were merged:

.. list-table:: Narrow gears lost after their trial before LMS, and trials that returned to wide, 16- to 256-QAM
   :header-rows: 1

   * - Start of the narrow gear
     - Lost
     - Trials failed
   * - no trial, j = j_n - 1 for 511 symbols (build before)
     - 0, 6, 10, 58, 17
     - none
   * - trial to 655,360, j = j_n - 2 then j_n - 1
     - 0, 3, 0, 5, 1
     - 1, 3, 17, 28, 34
   * - trial to 786,432, j = j_n - 2 then j_n - 1
     - 0, 1, 0, 0, 1
     - 1, 6, 32, 34, 62
   * - trial to the entry threshold and 3/4 of the entry figure (as built)
     - 0, 0, 0, 1, 1
     - 1, 7, 17, 32, 35

The model's clean channel of ``make eq-lock`` has no band-edge loop and
no FREQ period. The table gives the narrow gears that returned to wide for
16 posts or more (a trial that failed included) and the EQ_DD falls,
16- to 256-QAM, with the trial as built, over 24 seeds (192 acquisitions
an order, with the study's programs run at 24 seeds where the target
runs 8):

.. list-table::
   :header-rows: 1

   * - Start of the narrow gear
     - Returns to wide
     - EQ_DD falls
   * - mean advance over 2^7 symbols (as built)
     - 0, 1, 0, 2, 0
     - 0, 0, 0, 0, 0
   * - mean advance over 2^6 symbols
     - 0, 0, 1, 3, 4
     - 0, 0, 0, 2, 2
   * - mean advance over 2^8 symbols
     - 0, 1, 0, 5, 0
     - 0, 0, 0, 4, 0
   * - mean f over 2^7 symbols
     - 0, 1, 0, 3, 0
     - 0, 0, 0, 4, 0
   * - f of one symbol
     - 1, 0, 62, 47, 71
     - 0, 0, 0, 3, 0

A longer average does worse because it still holds the pull-in
before lock, and a phase slip of the wide gear inside the window biases it.

Offload
~~~~~~~

At the square orders nothing is offloaded before ``EQ_LMS``. A
constant-modulus equalizer that
converged at an offset Delta carries it as a phase ramp across its taps
(2 pi Delta per symbol of distance from the centre tap), and moving the
frequency to the front turns every tap by that ramp. The offload must
therefore be slow enough for the LMS update to follow across the taps'
reach. The tap update at the built-in LMS step has a time constant of about
1 / (2^-m E|a|^2), 385 symbols at 256-QAM and the same within a factor of
two at the other orders. With the offload's time constant 2^s symbols, a
tap k symbols from the centre lags its new phase by about 2 pi k Delta x 385
/ 2^s radians. We require this lag to stay below 0.06 radian for Delta = 5%
Rs and k = 4 (the reach of the in-span echoes), which leaves a -15 dB echo
tap with an error 40 dB under the main path. That needs s >= 13, which the
reset ``offload_shift`` of 10 gives at the square orders: a time constant
of 8,192 symbols. With s = 10 the same tap lagged 27 degrees, and a trial of
the loop on the model with an echo-free channel at 3% Rs lost EQ_DD
repeatedly during the offload.

The cross orders follow the same rule. Their earlier offload from the
narrow gear at s = ``offload_shift`` stood in for the frequency term they
lacked.

Every update with offloading on gives one post on ``o_foff_valid``,
``o_foff_chan``, ``o_foff_epoch`` and ``o_foff`` (the value ``post``, also
when it is zero), tagged with the symbol's channel and epoch. The derotator
adds the posts of a slot to its loop frequency F at the channel's next slot.
A change of F reaches the slicer after the matched filter's delay (20
samples, 10 symbols), the equalizer's centre tap (16 samples, 8 symbols),
a few cycles of pipeline and the wait for the channel's next slot at the
derotator (up to one slot, at most 8 symbols), so at most about 27 symbols
after the post. The time constant 2^13 = 8,192 symbols at the square orders
is 300 times that delay. Over the delay the posted frequency is removed at neither
place, which gives the loop a lag of about 1 degree for a residual of
3% Rs at the reset shift, and no step.

Bandwidths
~~~~~~~~~~

Loop noise bandwidth B_L T of the linear model (update of symbol n reaches
the rotation of symbol n + 3, detector slopes above) and the damping
g1 / (2 sqrt(g2)) at the reset gains. The cross orders are given at the
slope of -20 dB of residual interference, their stated worst case, and on
clean rings (``make eq-ring``):

=================== ================ ================ ======== ================ ========
Gear                16-QAM           32-QAM           64-QAM   128-QAM          256-QAM
=================== ================ ================ ======== ================ ========
wide (E4)           0.037            0.016 / 0.020    0.038    0.016 / 0.028    0.038
damping             0.73             0.73 / 0.83      0.74     0.74 / 1.00      0.74
narrow (E4)         0.0049           0.0012 / 0.0014  0.0050   0.0012 / 0.0019  0.0050
damping             0.75             0.74 / 0.84      0.76     0.75 / 1.02      0.76
LMS (DD)            0.0103           0.0103           0.0107   0.0105           0.0108
=================== ================ ================ ======== ================ ========

The DD damping is 0.73 to 0.80. At the clean end the cross orders' gears
are over-damped rather than under-damped, so the worst case sets the gains.

Reset gains, in the layout of ``gain_t``:

=================== =========== ======== =========== ========
Register            KP_MANTISSA KP_SHIFT KI_MANTISSA KI_SHIFT
=================== =========== ======== =========== ========
PHASE_GAIN_WIDE     6           7        7           13
PHASE_GAIN_NARROW   8           10       12          19
CARRIER_GAIN_TRK    13          13       11          20
=================== =========== ======== =========== ========

``OFFLOAD_SHIFT_RESET`` is 10 (``OFFLOAD_SLOW`` adds 3). The frequency
term's gain (mantissa 8, shift 12 + j_f) is the constant pair
``FLL_MANTISSA`` and ``FLL_SHIFT`` of ``dh_eq_pkg`` with ``fll_slow``, with
no register. It moves the residual by a fraction slope / 2^(19 + j_f) per
symbol, a first-order loop with a time constant of 2^(19 + j_f) / slope
symbols and B_L T of a quarter of its inverse (``make eq-ring``, G slope
per cycle per symbol measured at 1% Rs, 200,000 symbols):

============== ======= ================= ======= ================= =======
Frequency term 16-QAM  32-QAM            64-QAM  128-QAM           256-QAM
============== ======= ================= ======= ================= =======
G slope        436     6,467 / 12,649    471     2,055 / 14,018    468
time constant  1,200   2,590 / 1,330     1,110   4,080 / 600       1,120
B_L T          0.00021 0.00010 / 0.00019 0.00023 0.00006 / 0.00042 0.00022
============== ======= ================= ======= ================= =======

The cross orders are given at -20 dB / clean. A residual of 6% Rs sits at
0.67 of the linear slope, so the pull-in from there takes two to four time
constants. The pull-in range is +-6.25% Rs, the range of f, at every order.

Model decision
~~~~~~~~~~~~~~

The ring-weighted detector was compared with the plain fourth power of the
build before on the model before it was built. ``make eq-ring`` gives the
detector statistics (200,000 symbols a point) and the phase loop alone with
its gears and frequency term on a symbol-level channel (16 seeds a point,
20,000 symbols a run). ``make eq-ring-echo`` runs the whole equalizer model
from blind start on the top-level echo profiles against the model of build
93272e3 (16 seeds a case, 30,000 symbols a run).

Mean-to-spread ratio per symbol (mean of K over the spread of the complex
weighted fourth power), interference in dB to the constellation:

=================================== ===== ===== ===== ===== ===== =====
Detector                            clean -35   -30   -25   -20   -15
=================================== ===== ===== ===== ===== ===== =====
32-QAM, plain on (+-3, +-3) before  0.535 0.533 0.529 0.493 0.295 0.068
32-QAM, ring, table at -20 dB       1.19  1.17  1.15  1.05  0.625 0.206
32-QAM, ring, table made clean      1.33  1.16  1.13  0.986 0.515 0.143
128-QAM, plain before               0.146 0.145 0.144 0.143 0.138 0.125
128-QAM, ring, table at -20 dB      0.464 0.449 0.410 0.321 0.210 0.142
128-QAM, ring, table made clean     0.985 0.861 0.649 0.359 0.124 0.065
=================================== ===== ===== ===== ===== ===== =====

A table made for clean rings falls below the plain fourth power at -15 dB
at 128-QAM, and the table made at -20 dB stays above it from clean to
-15 dB at both cross orders. With the mean read from the symbols the ratio
at -20 dB stays between 0.52 and 0.72 at 32-QAM and between 0.19 and 0.23
at 128-QAM for scale errors of -1 to +1 dB. With bins on a fixed nominal
scale instead it falls to -0.15 (32-QAM) and 0.06 (128-QAM) at -1 dB.

The square orders keep the plain fourth power. At -15 dB a table made for
them reached 0.573 against 0.496 at 16-QAM, 0.392 against 0.399 at 64-QAM
and 0.386 against 0.379 at 256-QAM, and at 16-QAM it fell to 0.485 at
-1 dB of scale, so it is not at least as good at every square order.

Phase loop alone, acquisitions locked at the end of 20,000 symbols out of
16 (narrow gear, f within 0.05% Rs and rms phase error below 3 degrees over
the last 2,000 symbols), for residuals of 0.2% to 6% Rs:

======= === ============================== ====================
Order   dB  plain, before                  ring, as built
======= === ============================== ====================
32-QAM  -30 16 at 0.2 to 1%, 0 from 3%     16 at every residual
32-QAM  -25 16 at 0.2 to 1%, 0 from 3%     16 at every residual
32-QAM  -20 8 to 9 at 0.2 to 1%, 0 from 3% 16 to 5%, 14 at 6%
32-QAM  -15 0                              0
128-QAM -30 1 to 4 to 1%, 0 from 3%        13 to 15
128-QAM -25 0 to 4                         7 to 10
128-QAM -20 0 to 5                         0
128-QAM -15 0 to 1                         0
======= === ============================== ====================

Whole model, blind start on the top-level profiles (Es/N0 30 dB, residual
0.5% Rs at the pull-in corner and 3% Rs of either sign under echoes),
acquisitions that reach LMS within 30,000 symbols out of 16, linear and
decision feedback alike:

========= ============ ============== ==============
Order     Profile      before         ring, as built
========= ============ ============== ==============
32-QAM    corner       16             16
32-QAM    in-span      0              16
32-QAM    long         0              16
32-QAM    far          0              16
128-QAM   corner       7              15
128-QAM   in-span      0              15
128-QAM   long         0              0
128-QAM   far          0              7
========= ============ ============== ==============

The ring-weighted detector wins at both cross orders, at every level and
profile where either detector acquires, and it was built. 128-QAM on the
long profile (a -15 dB post-echo 6 symbols behind) and 128-QAM at -20 dB
of residual interference in the loop alone do not acquire with either
detector.

Adaptation
----------

The tap update is delayed LMS with a fixed delay of four symbols. In the
sweep of symbol n every tap is updated with the errors stored for symbol
n - 4: the feed-forward taps with e_ff and the regressor of symbol n - 4,
which is the delay line shifted by eight samples, and the feedback taps
with e_rot and the decisions d_{n-5} to d_{n-12}. The filter of symbol n
uses the taps before this update, so symbol n + 1 sees it.

For the feed-forward tap k, with e = e_ff(n - 4) and x its regressor, the
three update products are m1 = xr * (er + ei), m2 = er * (xr + xi) and
m3 = ei * (xr - xi), which give e * conj(x) = (m1 - m3, m1 - m2). For the
feedback tap b_k, with e = e_rot(n - 4) and D = d_{n-4-k},

    u = 512 * e * conj(D) = (512 (er Dr + ei Di), 512 (ei Dr - er Di))

With the step shift m, every part u of either kind is applied as

``tap += (u >> m) + ((u >> (m - 1)) AND 1)``, saturated to 20 bits,

which rounds to nearest. The step is 2^-m in level units. The shift m
comes from ``EQ_STEP``: ``lms_step`` in ``EQ_LMS`` and ``cma_step`` in
``EQ_CMA``. A field value of zero selects the built-in shift of the order,
which is the LMS step shift of the table in ``EQ_LMS`` and that shift plus 2
in ``EQ_CMA``. Any other value (1 to 31) is the shift itself. Both fields
reset to zero (``CMA_STEP_RESET`` and ``LMS_STEP_RESET``), so the built-in
steps apply unless software writes the register. The built-in LMS steps are
about 25 times below the bound 2 / (32 E|a|^2) of plain LMS, which leaves
room for the four-symbol delay.

``loopctl``, ``mode.order``, ``mode.dfe``, the two step fields and the three
loop gains and ``offload_shift`` of ``tune`` are sampled at the swap that
starts the channel's slot and hold for every symbol that completes in the
slot, including a last symbol whose sweep runs after the swap.

.. list-table::
   :header-rows: 1

   * - Mode
     - Feed-forward taps
     - Feedback taps
     - e_rot stored for the symbol
   * - ``EQ_HOLD``
     - never written
     - never written
     - zero
   * - ``EQ_CMA``
     - updated
     - kept unchanged while the feedback is kept (Mode changes), written
       to zero otherwise
     - constant-modulus error
   * - ``EQ_LMS``, linear
     - updated
     - written to zero
     - decision-directed error
   * - ``EQ_LMS``, ``mode.dfe`` set
     - updated
     - updated
     - decision-directed error

The unused mode code 3 acts as ``EQ_HOLD``, and the reserved order codes
act as 256-QAM. An update of the first four symbols after a start uses the
zero errors of the fresh context.

A symbol whose decision-directed error exceeds 1,024 LSBs (two levels) on
either axis is an overload. It stores a zero error in ``EQ_LMS``, so it
makes no tap update, and its phase-loop error E is zero. Inside the
constellation the error never exceeds 512 LSBs, so only a slicer input well
outside the outermost level (or deep in a missing corner of a cross
constellation) is dropped. Its error power still enters the lock detector.

In ``EQ_CMA`` a symbol is dropped (zero error, E = 0, K = 0) when
zr^2 + zi^2 exceeds M x 2^18, with M = 39, 62, 142, 227 and 539 for 16- to
256-QAM (the largest squared modulus of the order plus two levels, squared,
in level units). A square test would also drop the outer points of a
constellation that still turns, and constant modulus then settles about
1 dB high on 256-QAM. The modulus test passes a turning constellation at
every phase and still catches a level step.

Mode changes
~~~~~~~~~~~~

The sequencer changes ``loopctl.eq_mode`` between ``EQ_CMA`` and ``EQ_LMS``
in either direction while the channel runs. Neither switch restarts the
channel, and the feed-forward taps and the phase loop carry over as they
are.

- Every stored error pair is tagged with the mode of the slot in which it
  was made. The update of symbol n applies the errors of symbol n - 4 only
  if their tag equals the mode of symbol n, and otherwise adds zero. The
  first four symbols after a switch therefore leave the taps unchanged, and
  no constant-modulus error ever drives a feedback tap.
- Every update in linear ``EQ_LMS`` writes the feedback taps to zero. In
  decision-feedback mode ``EQ_CMA`` keeps the feedback while the phase
  loop's gear that the channel's previous slot left is narrow, as read when
  the slot's first sweep starts. The feedback sum is then formed as in
  ``EQ_LMS`` and the update leaves the taps unchanged. While that gear is
  wide every update in ``EQ_CMA`` writes them to zero.
- Since kept taps stay applied, the forward taps do not learn an echo that
  the feedback cancels, and a return to LMS continues from the taps that
  LMS left. A fresh context holds zero feedback taps, so a blind start runs
  constant modulus without feedback.
- The phase loop keeps Theta, f, A and the gear across a switch and changes
  only its detector and gain.

Level steps
-----------

The AGC flags the tokens of a level step (``tok.hold``). Each channel keeps
a hold count h of 8 bits. Every token with ``data_valid`` that enters the
delay line sets h = 136 if it carries ``tok.hold``, and otherwise h = h - 1
if h is not zero. A symbol is held when h is not zero right after its
on-time sample has entered the line, or when the channel's own level
detector holds it (self-hold, below).

Of the count, 88 samples cover the 32 samples of the symbol's own span, the
41 taps of the matched filter (40 samples) and the 16 output intervals of
the interpolator's prototype (16 samples), so a symbol is held while any
sample in its span carries the flag or was computed from one that did
upstream. The last 48 samples (24 symbols, h from 48 down to 1) have clean
spans and restore the amplitude at the slicer before the hold ends.

For a held symbol:

- ``o_dec.hold`` is set, and the decision is otherwise normal,
- e_rot and e_ff are stored as zero, so the update four symbols later makes
  no change, also of the feedback taps,
- the phase loop runs with E = 0, or in a level step's hold span with the
  decision-directed detector with the loop error mean (Loop error mean),
  the offload goes on, and A and the gear are unchanged,
- the decision error power average is not updated,
- the slot's lock post is neither good nor bad (below).

Amplitude after a step
~~~~~~~~~~~~~~~~~~~~~~

The hold keeps the taps from learning the step, but it does not restore the
amplitude. The AGC's first correction of a step rests on 8 to 31 samples,
and the first ramp update that ends its flag on 64, so the slicer still sees
an amplitude error when the span has passed. The tap update alone removes it
at the LMS rate, with a time constant of about 1 / (2^-16 x 170), or 385
symbols, on 256-QAM, whose outer level has a margin of one level in 15
(0.56 dB), so an error near 1 dB would flip outer decisions for a few
hundred symbols after the hold.

We confirmed this on a model outside the repository before building the
restore: the AGC's step rules copied from the testbench's bit-exact model,
256-QAM shaped with roll-off 0.15 at 2.31 samples per symbol and 40 dB MER, a
matched filter with ideal timing, one gain tap adapted by delayed LMS at the
built-in step, and the 88-sample hold. Over 32 steps of 20 dB (16 seeds, up
and down) the amplitude error when the hold ended reached 1.45 dB, and 168
symbol errors fell after the hold, 53 in the worst step. On 16-QAM the same
steps left no error after the hold.

Each channel therefore keeps a slicer gain a, which scales the rotation (see
Slicer input) and moves only in ``EQ_LMS``. It is a 20-bit value with one at
2^18, kept as a ring of four entries: symbol n writes the gain after its
update at n mod 4, reads the gain before it at (n - 1) mod 4, and is scaled
by a_n, the entry at (n + 1) mod 4 that symbol n - 3 left, taken as
floor(a / 16). Each symbol in ``EQ_LMS`` makes one step of the kinds below,
chosen when its sweep starts:

============ ======================================= ===== ====
Kind         Symbols                                 k     Leak
============ ======================================= ===== ====
fast         held, 25 <= h <= 48, or h = 0 and       3     no
             self-held with 13 <= s <= 24
slow         held, 1 <= h <= 24, or h = 0 and        5     no
             self-held with 1 <= s <= 12
track        not held, tracking count t above zero   6     yes
leak         not held, t = 0                         none  yes
============ ======================================= ===== ====

Here s is the self-hold count as the symbol's sweep starts, before its own
decrement (Level detector). A held symbol with h above 48 and every symbol
outside ``EQ_LMS`` make no step. A fast or slow symbol sets t = 511, and a track symbol lowers it by
one. The step reads only the inner levels, plus or minus 1 and 3 on each
axis, which an amplitude error of up to about 2 dB cannot flip. With d the
decision and z the slicer input of the symbol, per axis

    q = 512 d - z if d is 1 or 3, z - 512 d if d is -1 or -3, else 0

except that at 32-QAM an axis with ``|512 d - z|`` above 512 gives q = 0. Only
the corner clamp produces such an axis there (Decision), and its error
measures the clamp, not the gain.

and with q the sum of both axes less the part floor(p k / 4) that the turn
of the decisions gives it (Level detector), and a the gain before the
symbol,

    a' = clamp( a + q 2^(9 - k) - L, 2^17, 2^19 - 16 )
    L  = clamp( floor( (a - 2^18) / 2^10 ), -4, 4 ) for track and leak, else 0

which moves a by 2^-k of the inner error in level units. The clamp keeps
the applied gain between one half and just under two, so the scaled table
entry fits 17 bits. A fresh context holds a = one in every entry and t = 0,
so a channel that never meets a step in LMS rotates with the gain of one.

The gain does not track outside the 511 symbols after a restore, because a
tracking step fast enough to follow a small level step costs too much on a
steady signal. In a study model outside the repository (the AGC's rules in
floating point, 8 seeds, 32 steps a case, and for the steady signal 8 runs
of 63,000 symbols at Es/N0 29 dB) a gain that made a track step on every
symbol outside the hold gave:

============ ================== =================== =====================
Track step   MER at 29 dB       Symbol errors       1 dB steps up, down
============ ================== =================== =====================
none         28.77 dB           2,872               612, 721 packets
2^-6         27.77 dB           8,862               1, 0 packets
2^-7         28.35 dB           4,538               86, 0 packets
2^-8         28.62 dB           3,340               400, 419 packets
============ ================== =================== =====================

Steps of 2 to 5 dB missed the allowed transient with every step size,
since the AGC's level-change jump arrives after the gain has followed part
of the step. Reading only the levels of plus and minus 1, which a step of
up to 6 dB cannot flip, with steps of 2^-3 and 2^-4 kept the channel from
locking on 8 and 7 of 8 seeds, and with 2^-5 and 2^-6 the 1 dB steps cost
66 to 85 and 345 to 363 packets.

The fast and slow steps restore the amplitude within the last 24 symbols of
the hold. The tracking steps then follow the AGC's ramp updates, which still
move its gain after the flag falls, while the leak hands the correction over
to the tap update and the AGC. The leak moves a by at most 4 LSBs (2^-16) a
symbol, so the tap update, with its time constant of 385 symbols at
256-QAM, lags the hand-over by about 385 x 2^-16 of amplitude (0.05 dB)
however large the correction is. A leak of (a - 1) / 2^10 without the
bound would hand a gain of 1.43, which a setpoint write of -4.5 dB leaves,
over with a lag of 1.4 dB, past the outer level's margin. A gain left
less than 2^-8 above one stays there, which the taps absorb.

The settings come from the model above. With them it left no symbol error
after the hold in the 32 steps, with at most 0.26 dB of amplitude error when
the hold ended. Three results set the design:

- Without the leak the later AGC ramp updates arrive on top of the restored
  gain, and one step kept 1,842 errors, so the gain must hand over.
- The gain must act within a few symbols of the slicer. Applied at the
  equalizer input, 10 symbols of loop delay made the same setting oscillate
  (2,659 errors, 1,246 in one step), and the slower settings that stayed
  stable needed 48 to 64 symbols and still left 12 to 24 errors.
- At 4.6 samples per symbol (D = 2) the same setting left 9 errors over
  32 steps, because the AGC's ramp there still moves the gain by up to 1 dB
  after the hold.

Level detector
~~~~~~~~~~~~~~

The AGC's sample tests (step sums, window and low run) find most steps up
of 3 dB or more and down of 6 dB or more (AGC note, Level-step figures).
Another step is flagged only by a gear rule (held jump, level change or
reacquire), so a step below about 1.5 dB is flagged late or never, and a
larger one reaches the slicer unflagged for the 64 to 300 samples before
the AGC's first held correction. A gain error near 1 dB alone lifts the
decision error figure past ``eq_exit`` within a few hundred symbols. Each channel at 16- to
256-QAM therefore watches the mean of its own inner error and holds itself
when the mean drifts. 1024-QAM has no detector (1024-QAM, Level steps).

The detector reads q, the inner error sum of the gain step (levels plus or
minus 1 and 3, with the 32-QAM rule) less the part that a rotation of the
decisions gives it (below), bounded to plus or minus 2,047, and w, the
outer error. With L the largest level of the order (3, 5, 7, 11 and
15 from 16- to 256-QAM), each axis decided as plus or minus L adds
``|z| - 512 L`` to w, and the sum is bounded to plus or minus 2,047. So w is
positive when the slicer input lies beyond the outer level. The detector
keeps four averages:

- the noise mean N, 21 bits. Every symbol with h = 0, in every mode, sets
  N = N - floor(N / 2^10) + |q|. A self-held symbol therefore updates N,
  so the threshold follows a noise burst that the detector took for a
  level error, while a symbol held by the AGC does not.
- the level average V and the outer average W, 16 bits signed each. A
  symbol in ``EQ_LMS`` after the phase detector's hand-over (Loop filter)
  that is not held updates them as below, with the floor toward minus
  infinity. Every other symbol sets V = W = 0.
- the spread average D, 19 bits, and the last normalized inner error g,
  12 bits signed. Every symbol with h = 0, in every mode, updates them as
  N is updated.
- the turn average R, 18 bits signed. Every symbol with h = 0, in every
  mode, updates it as N is updated.

The spread measures how much the inner error changes from one inner axis
to the next once it is scaled to one level. For an axis decided as plus or
minus 1 or 3 (with the 32-QAM rule) the normalized error is three times its
inner error at plus or minus 1 and the inner error itself at plus or minus
3, bounded to plus or minus 2,047. A gain error gives every inner axis the
same normalized error, while a spread of the errors changes it from axis to
axis. The symbol takes its real axis and then its imaginary axis. For each
inner axis it adds the magnitude of the normalized error less g to a sum s
and then sets g to the normalized error. With s bounded to 4,095 it sets
D = D - floor(D / 2^7) + s. We call m_D = floor(D / 2^7) the mean spread.

The first symbols of a noise burst spread the inner errors with no bias,
and D rises with its time constant of 128 symbols, eight times faster than
N, so the gate needs only part of the rise. A level step leaves D alone up
to about 2 dB down, beyond which a sent 5 decided as 3 raises it too.

The phase loop's lag phi on a carrier ramp moves the real axis of a symbol
by 512 phi times the imaginary level and the imaginary axis by 512 phi
times the real level, with the sign of the axis' own level in q. This part
has no mean, but V follows it within its 16 symbols, while D and N follow
the growing lag only later, so on the model V passed both gates within 100
to 250 symbols of the start of a ramp. The detector therefore takes the
rotation out of q, using the turn of the same decisions.

The turn of a symbol is ``zim dre - zre dim``, the phase detector's own
product pair, which a rotation by phi makes 512 phi ``|d|^2``. Scaled by
one over E|d|^2 of the order with two fraction bits, floored and bounded
to plus or minus 4,095, it is

============ ========= ======================
Order        E|d|^2    Scale
============ ========= ======================
16-QAM       10        13 / 2^5
32-QAM       20        13 / 2^6
64-QAM       42        3 / 2^5
128-QAM      82        3 / 2^6
256-QAM      170       3 / 2^7
============ ========= ======================

and R = R - floor(R / 16) + u for the scaled turn u. A symbol reads R as
the symbol before left it and takes p = floor(R / 16), bounded to plus or
minus 127, which is 512 phi in quarter LSBs (a lag of up to 3.6 degrees).
With k the imaginary level signed by the real one if the real axis is an
inner axis, less the real level signed by the imaginary one if the
imaginary axis is, the rotation's part of the symbol's inner error sum is
floor(p k / 4), and

    q = clamp( q_0 - floor(p k / 4), -2,047, 2,047 )

where q_0 is the inner error sum of the gain step. The gain step reads
q_0 - floor(p k / 4) as well, without the bound, except in a self-restore, which reads its
own bounded sum (Level detector). A level error gives the decisions no
turn, so R and q keep it.

An updating symbol first sets W = W - floor(W / 16) + w. If then W > T_W
and W > 20 m_D, it triggers toward a lower gain and sets W = V = 0. It then
sets V = V - floor(V / 16) + q. If it has not triggered yet, |V| > T and
|V| > 10 m_D, then

- with V > 0 it triggers toward a higher gain,
- with V < 0 and W > 1,024 it triggers toward a lower gain,
- with V < 0 and W at most 1,024 it sets V = 0 and does not trigger,

and a trigger sets V = W = 0. A step up fills the outer level with large
outward errors within about 20 symbols, while a step down empties it. The
third case keeps a step down from triggering toward a lower gain, which the
inner error can ask for from about -1.9 dB on because a sent 5 is decided
as 3. With m = floor(N / 2^10), the threshold T is the larger of a floor
and a noise term, both sums of shifted terms:

======== ====== ================
Order    Floor  Noise term
======== ====== ================
16-QAM   1,344  16 m + 8 m
32-QAM   672    32 m - 4 m
64-QAM   672    32 m - 4 m
128-QAM  336    32 m + 2 m
256-QAM  336    32 m + 8 m
======== ====== ================

V settles at 16 times the mean of q, which for a relative amplitude error e
is about 8,192 e at 256-QAM, 16,384 e at 64-QAM and 32,768 e at 16-QAM, so
on a clean channel the floor is an error of 0.35 dB at the square orders.
The noise term keeps a channel near the symbol error rate of 10^-3 from
triggering on its own noise.

T_W is the larger of 4,096 (16- and 32-QAM), 3,072 (64- and 128-QAM) or
2,048 (256-QAM) and four times the noise term of T. Noise biases W upward,
because an outer decision only takes inputs beyond the next boundary in, so
the noise term keeps a channel that has just handed over with a high
figure from triggering. On the steady channels of ``make eq-step``
(Level-step figures) W reached at most 1,542 (16-QAM at 17.6 dB), 1,560
(64-QAM at 24.0 dB) and 1,159 (256-QAM at 30.1 dB).

A trigger takes effect four symbols later. Symbol n writes its trigger
(none, lower or higher, 2 bits) into a ring of four at n mod 4, and the
sweep of symbol n + 4 reads it when it starts. For a trigger it sets the
self-hold count s = 24 and the direction bit u (1 for a higher gain). A
symbol is self-held when s is not zero at its sweep start, and then lowers s
by one, so a trigger holds symbols n + 4 to n + 27. The three symbols
already started when the trigger forms are not held. A new trigger during a
self-hold restarts the count at 24 and sets u again.

A self-held symbol is held as in Level steps (``o_dec.hold``, zero errors,
phase loop error zero, no figure update, neutral lock post). With h = 0 in
``EQ_LMS`` it makes the fast step while s is 13 to 24 and the slow step
while s is 1 to 12, and sets t = 511, so the tracking period follows as
after an AGC hold. Its step reads a changed error sum: with u = 1 an axis
decided as plus or minus 3 whose q is negative adds nothing, and the sum of
the two axes is bounded to plus or minus 512. The first rule keeps the
sent 5 decided as 3 out of a restore toward a higher gain. The bound keeps
one symbol from moving a by more than one eighth. The first 20 to 30
symbols after a step still carry the matched filter's transient, and
without the bound a few large errors there can push a past -3.5 dB, where
the inner errors of sent 3s decided as 1 drive it on to the rail.

The inner error misleads the restore beyond about -1.9 dB, where a sent 5
is decided as 3, so a self-restore can move a the wrong way until the AGC's
held correction arrives. A flagged hold therefore undoes it. A noise burst
can also trigger the detector and end in a fallback to constant modulus,
where no track or leak step hands the self-restore over, so the first
symbol outside ``EQ_LMS`` undoes it too. Each channel keeps the gain before
a restore period, b = floor(a / 16) in 15 bits, a flag r that marks the
period open and a flag x that marks a self-restore since b was kept or
since the last revert. At its sweep start each symbol in turn

1. marks itself as a revert symbol and clears x, if r is set and either h
   is not zero and x is set, or the mode is not ``EQ_LMS`` and the symbol is
   not self-held (s = 0). The second case also clears r, and a revert symbol
   outside ``EQ_LMS`` sets t = 0,
2. clears r and x, if t = 0, h = 0 and s = 0,
3. sets r, if r is clear, s = 24 before its decrement, h = 0 and the mode is
   ``EQ_LMS``, and its gain update stores b from the entry it reads, the
   gain a before the symbol,
4. sets x, if r is set, the symbol is self-held, h = 0 and the mode is
   ``EQ_LMS``.

The revert symbol's gain update starts from 16 b instead of the entry at
(n - 1) mod 4, and then makes the step of its own kind. Outside ``EQ_LMS``
it makes none, so it writes 16 b into a[n mod 4]. A self-held symbol outside
``EQ_LMS`` with h = 0 keeps r.

So a restore period opens at the first self-hold that finds r clear,
whatever t is, and stays open through every later self-hold, flagged hold
and the tracking after them, until t runs out on a symbol that is not held.
A chain of self-restores within one tracking period keeps the gain from
before its first self-hold. The first flagged symbol after a self-restore
starts from it, while a later flagged hold of the same period, with no
self-restore between, keeps the restore of the hold before it, since the
AGC's held moves of one setpoint write or level step build on each other.
A fallback anywhere in the period starts from b. The cleared r, x and t are
written at the sweep start with the counts, and the gain at S + 21 with the
other gain writes, so a restart cancels the gain write of a revert symbol
but not its flags and t (Restart).

A figure that climbed during the unflagged part of a step would keep the
lock posts bad after the hold. The first self-held symbol (s = 24 before its
decrement), and at 16- to 256-QAM every symbol in ``EQ_LMS`` with h = 136,
therefore sets A_p = min(A_p, 4,096 x 256) after its own update. The
weighted figure is then at most 8,192, below the reset ``eq_enter`` of
12,288 at every order.

Level-step figures
~~~~~~~~~~~~~~~~~~

``make eq-step`` runs the model with a floating-point copy of the AGC's
gear, level-step and setpoint rules (D = 1), 256-QAM at roll-off 0.15 and
two samples per symbol, noiseless. ``carrier_track`` is set throughout, as
from PHASE on, and the offload posts move a derotator ahead of the AGC.
Every run was in ``EQ_LMS`` within 3,600 symbols of its start. Events
begin after 24,000 symbols and come 12,000 symbols apart, and each is
judged on the uncorrectable packets whose first wrong symbol falls in its
span (Reed-Solomon t = 8 after the depth-12 deinterleaver). Sixteen seeds
give 32 steps down and 32 up per size:

======== ========== ============= =============== ============
Step     Direction  Packets, all  Steps over 4    EQ_DD falls
======== ========== ============= =============== ============
1 dB     down       0             0               0
1 dB     up         0             0               0
1.5 dB   down       12            1               0
1.5 dB   up         0             0               0
2 dB     down       0             0               0
2 dB     up         0             0               0
3 dB     down       0             0               0
3 dB     up         4             0               0
6 dB     down       18            2               0
6 dB     up         0             0               0
10 dB    down       0             0               0
10 dB    up         0             0               0
15 dB    down       0             0               0
15 dB    up         0             0               0
20 dB    down       0             0               0
20 dB    up         0             0               0
======== ========== ============= =============== ============

Of the setpoint writes (8 seeds, writes to +1.77, -3, -4.5 and -6 dB,
each followed by a return to the built-in setpoint) none costs an
uncorrectable packet or causes a fall.
On a steady channel (4 seeds of 250,000 symbols a case) the detector did
not trigger in 10^6 symbols at 16-, 64- and 256-QAM, clean or at the Es/N0
of a symbol error rate of 10^-3 (17.6, 24.0 and 30.1 dB), and EQ_DD did
not fall.

Steps of 1.5 dB down miss the allowed transient (at most 4 uncorrectable
packets a step) on 1 of 32 steps and steps of 6 dB down on 2 of 32 (Known
limitations). Over 64 seeds (``eq_step steps 64``, 128 steps each way per
size) the misses are 1 of 128 at 1.5 dB down, 3 at 2 dB down, 1 at 2 dB
up (69 packets), 2 at 3 dB down and 3 at 6 dB down, and none elsewhere,
and EQ_DD does not fall.

``make eq-step-burst`` locks the same noiseless channel, optionally with an
echo profile of the top-level bench and decision feedback, and then adds
two noise bursts of 1,000 symbols, 16,000 symbols apart, at Es/N0 12, 18
and 24 dB. Sixteen seeds give 32 bursts a row. A run that is not in
``EQ_LMS`` 2,000 symbols before the first burst is left out, which happens
only on the 256-QAM long and far profiles (Known limitations). A burst falls if
EQ_DD falls during it or in the 12,000 symbols after it, is late if EQ_DD
is not back at the end of those symbols, and its return is the number of
symbols from its end to the last rise of EQ_DD. The same target builds the
model with the detector's triggers left out (``LEVEL_DETECTOR=0``) for
reference:

======== ======== ====== ======= ===== ============ ======= ===== ============
\        \        \      Detector                   Detector off
-------- -------- ------ -------------------------- --------------------------
Order    Profile  Es/N0  Falls   Late  Worst return Falls   Late  Worst return
======== ======== ====== ======= ===== ============ ======= ===== ============
256-QAM  none     12 dB  32      0     11,282       32      0     611
256-QAM  none     18 dB  26      1     5,428        10      0     10,249
256-QAM  none     24 dB  7       0     7,640        0       0     none
256-QAM  in-span  12 dB  30      0     8,456        32      0     2,200
256-QAM  in-span  18 dB  25      0     9,257        10      0     9,545
256-QAM  in-span  24 dB  11      0     4,033        0       0     none
64-QAM   none     12 dB  32      0     642          32      0     689
64-QAM   none     18 dB  32      0     337          32      0     320
64-QAM   none     24 dB  0       0     none         0       0     none
64-QAM   long     12 dB  32      0     819          32      0     830
64-QAM   long     18 dB  32      0     476          32      0     442
64-QAM   long     24 dB  0       0     none         0       0     none
16-QAM   none     12 dB  23      0     252          22      0     268
16-QAM   none     18 dB  0       0     none         0       0     none
16-QAM   none     24 dB  0       0     none         0       0     none
======== ======== ====== ======= ===== ============ ======= ===== ============

The worst return counts the bursts that were back in time. The detector
triggers during 22 to 32 of the 32 bursts of every 256-QAM row above, during
5 to 24 at 64-QAM and during 10, 1 and 0 at 16-QAM, since the spread gate
holds back most but not all of the triggers that the first symbols of a
burst give. On the 256-QAM long and far profiles, where the channel falls
after most bursts of 12 and 18 dB with or without the detector, it
triggered during four bursts, and falls and late returns are the same with
and without it (Known limitations).

Restart
-------

A restart pulse of a channel (``i_restart``) in cycle t cancels that
channel's symbols in flight. A token's sample enters the line two cycles
after its ``i_tok_valid``, and a sweep starts in its cycle S - 1, when the
symbol count is read.

- A symbol whose sweep started before cycle t makes no context write
  (taps, feedback taps, decision ring, errors, averages, held flag, phase
  loop, loop error mean, slicer gain, and the level detector's V, N, W,
  trigger and b) and
  no offload post in cycle t or later, and its decision still leaves on
  ``o_dec``. The symbol count, t, s, u and r are written when the sweep
  starts, so a symbol that has started always counts in them.
- A symbol whose on-time sample entered the line in cycle t or before and
  whose sweep would start in cycle t or later never starts, so it gives no
  decision and leaves the symbol count unchanged.
- A symbol whose on-time sample enters the line after cycle t is not
  cancelled. At the top level the epoch gate drops such a sample.

Writes made before cycle t went to the channel's old context, which the
context store replaces by a fresh one, so nothing of a cancelled symbol
reaches the context that the new epoch starts from. Without this rule a
symbol whose sweep started late could write a decision-directed error and
a phase loop update into the fresh context (``make test-tb-stale-lms``,
restart 96 of 128).

Restart within a slot
~~~~~~~~~~~~~~~~~~~~~

A restart pulse in cycle t can fall inside the channel's slot at a stage,
while the channel's context is that stage's working set. The same rule then
holds at every stage that keeps a context (decimator, AGC, interpolator,
timing detector, derotator, matched filter and equalizer):

- Every sample of the channel that reaches the stage input in cycle t or
  later within that slot left the scheduler before the restart and carries
  the old epoch. The epoch gate ahead of the stage drops it with its on-time
  flag, so it starts nothing in the stage.
- No sample of the new epoch reaches the stage in that slot, because the
  restart flushes the channel's FIFO and the scheduler waits for the start
  watermark at a later slot start.
- Samples that passed the stage input before cycle t finish in the working
  set and leave with the old epoch, so the next stage's gate drops them, and
  their loop and lock posts are dropped by the post gates. In the equalizer
  the cancel rule above applies as well.
- Every write to the channel's working or retired set from cycle t on is
  lost, because the channel's next swap at the stage delivers the reset
  context.

The new epoch therefore starts at every stage from the reset context with
its first sample, and the other channels see nothing of the restart.
``make test-tb-restart-slot`` restarts channel 2 77 times, each pulse 5
cycles later in the frame of 384 cycles than the last, so the pulses fall at
every phase of the channel's slot at every stage. A probe checks the rule at
every stage input and the first swap into the channel at all seven stores,
and the other seven channels' values at every probe point and their packets
must equal those of a control run without the restarts.

Lock detector
-------------

The lock detector averages the decision error power of every symbol that is
not held, in every mode, including ``EQ_CMA`` and ``EQ_HOLD``:

- The per-symbol figure is p = min(floor((er^2 + ei^2) / 16), 2^20 - 1),
  where (er, ei) is the decision-directed error ``sat16(512 * d - z)``. One
  unit of p is 2^-14 of a level squared (16 slicer LSBs squared).
- The average is kept as A_p = 256 times the figure, in 28 bits of the
  channel's context. Every symbol that is not held sets
  A_p = A_p - floor(A_p / 256) + p, a leaky average with a time constant of
  256 symbols.
- A fresh context holds A_p = 65,535 x 256, so a channel starts as bad.

The figure F = floor(A_p / 256) of the channel whose slot has just ended is
weighted by the channel's order: W = 2F for 16-, 32- and 64-QAM,
W = F + floor(F / 2) for 128-QAM and W = F for 256-QAM. The post leaves two
cycles after the drain window closes, so it includes every symbol of the
slot, and there is one post per slot. It carries the channel and the epoch
that the slot's first beat carried, and

- ``good`` when W < ``eq_enter``, the channel's gear is narrow and past
  its trial (S = 511) or the slot ran in ``EQ_LMS`` without the phase loop
  (``carrier_enable`` clear),
  the slot held no held symbol, and the post is not bad,
- ``bad`` when W > ``eq_exit``, or when the slot ran in ``EQ_LMS`` with the
  phase loop and the channel's gear is wide, and in either case the slot
  held no held symbol.

A post is never both good and bad. Where software programs ``eq_enter``
above ``eq_exit``, a figure between the two is bad.

With every post the stage gives the phase loop's carrier verdict on
``o_lock_carrier``, with the post's channel and epoch: good when the gear
left by the slot's last symbol is narrow and past its trial, bad when it is
wide, and neither in the trial or when the slot held a held symbol. The sequencer judges LOCK.CARRIER from it
once the channel tracks (sequencer note).

The second ``bad`` rule returns a channel to constant modulus when its
phase loop has lost lock in LMS while the decision error figure stays just
under ``eq_exit``. Without it a channel was seen to stay in LMS at about
23.5 dB for 14,000 symbols, with the gear wide for most of that time,
until the sequencer restarted it at the FRAME limit.

The gear is the one left by the slot's last symbol. A slot "held a held
symbol" when the context's held flag is set after the drain: the first
symbol of a slot sets the flag to its own hold, and every later symbol of
the slot ORs its hold into it. A slot without symbols keeps the flag of the
slot before. ``eq_enter`` and ``eq_exit`` (``EQ_THRESH``) are sampled one
cycle before the post.

Noise alone gives about the same F at every order for the same symbol error
rate, because the decision distance is 1,024 LSBs at every order. The
weights are there for the two cases that set the thresholds, which do not
scale that way: the figure that constant modulus leaves with the built-in
steps, and the figure of a constellation that rotates because the carrier
phase is not locked. ``make eq-floor`` measures both on the C model of the
previous revision of this note, which had no rotator (the echo channel of
``make test-eq-converge``, W sampled every 5,000 symbols from symbol 10,000
to 60,000):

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
``eq_exit`` lies below every rotating figure of 64-, 128- and 256-QAM. A
slowly rotating 16- or 32-QAM constellation can dip below ``eq_enter``,
which the narrow-gear condition now keeps from posting good.

The detector must meet these rates at roll-off 0.11 and 0.15, on signals at
or above the Es/N0 of a symbol error rate of 10^-3:

.. list-table::
   :header-rows: 1

   * - Verdict
     - Rate
   * - false lock, an EQ_DD rise that falls again before LOCK.TS
     - below 10^-9 per acquisition
   * - false unlock, an EQ_DD fall while LOCK.TS holds
     - below 10^-9 per verdict of 2,048 symbols

``make test-tb-lockdet`` (roll-off 0.15) and ``make test-tb-lockdet-011``
(roll-off 0.11) count both on noiseless 256-QAM at the target conditions,
where every rise that falls again and every fall while locked is false, and
judge the counts against these rates. ``make test-tb-lockdet-128`` and
``make test-tb-lockdet-032`` run the same at the cross orders. They also
count the LOCK.CARRIER rises that fall again before LOCK.TS, whose rate the
acquisition sequencer note states. The runs were made on the build with
the narrow gear's trial, before the loop error mean and the AGC's final
step-sum thresholds were merged, and the locked verdicts were counted on
builds before the trial. None was repeated on this build:

.. list-table::
   :header-rows: 1

   * - Run
     - EQ_DD rises that fell before LOCK.TS
     - LOCK.CARRIER rises that fell before LOCK.TS
     - EQ_DD falls while locked
   * - 256-QAM, roll-off 0.15
     - 0 in 32 acquisitions (below 0.094 each at 95%)
     - 0 in 32
     - 0 in 187.5 verdicts (below 0.016 each at 95%)
   * - 256-QAM, roll-off 0.11
     - 0 in 32
     - 0 in 32
     - 0 in 186.7 verdicts
   * - 128-QAM, roll-off 0.15
     - 1 in 30
     - 0 in 30
     - 0 in 186.9 verdicts
   * - 32-QAM, roll-off 0.15
     - 0 in 36 (below 0.083 each at 95%)
     - 0 in 36
     - 0 in 191.4 verdicts

A narrow gear that starts off by more than it holds turns the
constellation by up to about 20 degrees, or makes it slip by a quarter
turn every 700 or so symbols, so the figure rises past ``eq_exit`` after
LMS begins on it. The trial (Narrow gear entry) keeps such a gear from
posting good. The false-lock rate is met on these samples at 256-QAM and
at 32-QAM, and missed at 128-QAM by one EQ_DD rise. It fell in FRAME with
the phase loop in its narrow gear, while the decision error figure rose in
LMS around the phase detector's hand-over. Its cause was not traced.

The false-unlock rate is estimated from the figure's spread. A locked
channel at a symbol error rate of 10^-3 has a figure W of at most about
10,000 at every order (table below), and the 256-symbol average of a power
whose spread equals its mean has a spread of about 4.4% of W, so
``eq_exit`` = 16,384 lies more than 14 spreads above it, and EQ_DD needs four
bad posts in a row to fall, which gives the stated false-unlock rate. The roll-off does not enter the figure, which is taken after the
equalizer.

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

Echoes
------

On 256-QAM at 6.92 MBaud, noiseless, the equalizer must reach an MER of at
least 30 dB from blind acquisition in each echo case of ``test-tb-echo``:
the in-span profile (a -20 dB pre-echo and post-echoes of -15 and -25 dB)
in the linear and in the decision-feedback mode, and the long profile,
which adds a -15 dB post-echo 6 symbols behind the main path. The 32
feed-forward taps reach it from blind start in both modes, and in
decision-feedback mode the feedback taps take it over once LMS runs. The
30 dB holds for the long profile in decision-feedback mode only. In linear
mode the echo's second-order term (about -30 dB, 12 symbols behind) lies
beyond the forward taps and bounds the MER near 30 dB, so that case has no
figure.

The far profile adds to the in-span profile a -25 dB post-echo 8.2 symbols
behind the main path, beyond the 7.5 symbols that the forward taps reach
behind the centre tap and within the feedback taps. In decision-feedback
mode the equalizer must reach 30 dB from blind acquisition there as well.
The linear mode has no figure for the far profile: the part of the echo
that no forward tap reaches, about -25 dB, bounds its MER near 25 dB.

The same figures hold at 64- and 32-QAM for the in-span and the far
profile (``make test-tb-echo-orders``), since the echo residual, not the
order, sets the MER.

The echoes tilt the spectrum that the band-edge loop compares, so it
hands over at a biased frequency, and the frequency term pulls the rest
in (Frequency term). Every channel must reach transport-stream lock within
50,000 symbols of its start, and a fallback to constant modulus in
decision-feedback mode must return to LMS and transport-stream lock without
a restart and without a carrier lock event.

The results below were measured on the build that introduced the
ring-weighted detector and its frequency term, before the phase detector's
hand-over and every later change, and were not repeated on this build (one
run each, fixed seeds, +500 ppm and a carrier offset of +2% Rs, MER over
8,000 symbols or more after LOCK.TS):

.. list-table::
   :header-rows: 1

   * - Run, order
     - Profile
     - LOCK.TS, symbols
     - MER, linear
     - MER, decision feedback
   * - ``test-tb-echo``, 256-QAM
     - in-span
     - 15,403 and 12,145
     - 43.0 dB
     - 43.8 dB
   * - ``test-tb-echo``, 256-QAM
     - long
     - 21,885 and 15,385 (15,367 for the burst channel)
     - 26.2 dB (no figure)
     - 35.1 dB (35.1 dB on the burst channel)
   * - ``test-tb-echo``, 256-QAM
     - far
     - 17,003 and 13,747 (16,985 for the burst channel)
     - 28.9 dB (no figure)
     - 40.0 dB (39.4 dB on the burst channel)
   * - ``test-tb-echo-orders``, 64-QAM
     - in-span
     - 11,789 and 9,615
     - 43.3 dB
     - 43.7 dB
   * - ``test-tb-echo-orders``, 64-QAM
     - far
     - 11,777 and 9,603 (burst channel)
     - 29.2 dB (no figure)
     - 40.8 dB (burst channel)
   * - ``test-tb-echo-orders``, 32-QAM
     - in-span and far
     - every channel within 22,054
     - 42.6 dB in-span, 29.0 dB far (no figure)
     - 43.1 dB in-span, 40.2 dB far

After the noise burst of ``test-tb-echo`` both burst channels regained
LOCK.EQ_DD and LOCK.TS after 6,679 symbols without a restart and without
a carrier lock event, at 45.3 dB (long profile) and 41.9 dB (far
profile). In ``test-tb-echo-orders`` the 64- and 32-QAM burst channels
kept frame lock through the burst and were back after 722 symbols, at
35.8 and 30.2 dB over the 8,000 symbols after the return, and in
``test-tb-echo-128`` the 128-QAM burst channels were back after 7,401
(long profile) and 9,386 symbols (far profile).

A fallback keeps the feedback in use (Mode changes). With the feedback
taps written to zero, the -15 dB echo of the long profile, which LMS had
moved to them, went back to constant modulus, whose output at 256-QAM
then carried no decision structure. In a traced return of
``test-tb-echo`` the per-axis decision error was spread evenly over the
decision cell for 6,000 symbols after the burst, at a figure of about
11,000, which is the figure of random decisions (2 x 512^2 / 3 / 16 =
10,923) and lies below ``eq_enter``. EQ_DD rose on it, LMS did not
converge, the narrow gear was lost, and the frame timeout restarted the
channel.

Sweep grid and latency
----------------------

Symbols of one channel are at least six cycles apart because the samples of
a channel alternate between on-time and midpoint. Symbols of two channels
are not: the last beat of one slot and the first beat of the next can both
complete a symbol, three cycles apart, while each sweep holds all lanes for
six cycles. Sweeps therefore start on a fixed grid. A symbol completed in
beat 2k or 2k + 1 of a slot starts its sweep after beat 2k + 1, and since a
pair of beats completes at most one symbol, the grid never holds two.
Every sweep starts at the same cycle modulo 6.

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
     - symbol count read and incremented, errors of symbol n - 4 and their
       tag read, trigger of symbol n - 4 read at n mod 4, hold of the
       symbol, its gain step, revert and phase detector fixed, tracking
       and LMS counts, s, u and r written
   * - S to S + 5
     - lane reads, taps 0-15 then 16-31
   * - S + 5, S + 8
     - feed-forward taps 0-15, taps 16-31 written back
   * - S + 8
     - feedback taps b_2 to b_8 and decisions d_{n-2} to d_{n-8} read
   * - S + 9
     - rotator index P[(n+1) mod 4] and slicer gain a[(n+1) mod 4] read
   * - S + 10
     - feedback tap b_1, decision d_{n-1}, feedback update operands (b_1 to
       b_8, d_{n-5} to d_{n-12}) read, table entry scaled by the gain
   * - S + 11
     - feedback taps written back, rotation products formed
   * - S + 15
     - ``o_dec_valid``, decision written to the ring
   * - S + 16
     - level detector's R read
   * - S + 17
     - level detector's V, W, N, D and g and the loop error mean E_m read
   * - S + 18
     - slicer gain a[(n-1) mod 4] and the kept gain b read
   * - S + 18 to S + 21
     - phase loop state read (the gear at S + 18, A and f at S + 19, f and
       the gear at S + 20, Theta at S + 21)
   * - S + 19
     - back-rotation products formed
   * - S + 20
     - ``o_foff_valid``
   * - S + 21
     - errors, mode tag, held flag, error power average, slicer gain
       a[n mod 4], V, N, W, D, g, R, E_m, the trigger at n mod 4 and b
       written to the context
   * - S + 22
     - Theta, f, V, S, A, the gear and P[n mod 4] written to the context

The latency from the ``i_tok_valid`` of the token that completes the symbol
to ``o_dec_valid`` is 18 cycles when that token is beat 2k + 1 and 21 cycles
when it is beat 2k. ``o_foff_valid`` follows ``o_dec_valid`` by 5 cycles.
Decisions and posts leave in symbol order, at most one every six cycles.
The decision and the post carry the channel and epoch of the completing
token, so the top level can drop posts of an old epoch.

The rotator index and the gain that symbol n reads at S + 9 were written by
symbol n - 3 at its S + 22 and S + 21, at or before S + 4 of symbol n. The
gain that its update reads at S + 18 was written by symbol n - 1 at or
before S + 15.

The decision of one symbol reaches the slicer input of the next symbol of
the same channel in exactly six cycles: ring write at S + 15, which is
S + 9 of the next sweep, read at its S + 10, feedback sum at S + 11,
slicer sum at S + 13 and slicer input at S + 14. The rotator sits
ahead of the feedback sum and adds nothing to that loop. The phase update of
symbol n - 3 is written at its S + 22, at least 18 cycles after it started,
so at or before S + 4 of symbol n, well ahead of the read at S + 9. The
update of symbol n - 1 is written at or before S + 16 of symbol n, ahead of
the state reads from S + 18 on.

Context and RAM
---------------

The fields of ``eq_ctx_t`` from the most significant bit down:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - loop error mean E_m (signed)
     - 28
   * - turn average R (signed)
     - 18
   * - spread average D
     - 19
   * - last normalized inner error g (signed)
     - 12
   * - hand-over flag
     - 1
   * - LMS symbol count of the phase detector hand-over
     - 10
   * - gain tracking count t
     - 9
   * - slicer gain ring a, 4 entries of 20 bits
     - 80
   * - gain before the self-restore b
     - 15
   * - revert flag r
     - 1
   * - self-restore flag x
     - 1
   * - self-hold count s
     - 5
   * - self-hold direction u
     - 1
   * - trigger ring, 4 entries of 2 bits at n mod 4
     - 8
   * - level average V (signed)
     - 16
   * - outer average W (signed)
     - 16
   * - noise mean N
     - 21
   * - decision error power average A_p
     - 28
   * - held flag of the slot
     - 1
   * - hold count h
     - 8
   * - ring means M_1 then M_0
     - 50
   * - ring mean at the last check R
     - 15
   * - symbols since the last check
     - 10
   * - ring settled flag
     - 1
   * - fallback hold (``frozen``)
     - 1
   * - ``lms_last``
     - 1
   * - fourth power Q of the last symbol, real then imaginary
     - 16
   * - phase lock figure A (signed)
     - 32
   * - gear (1 = narrow)
     - 1
   * - settle count S
     - 9
   * - mean phase advance V (signed), in the narrow gear's trial the lock figure at the switch
     - 30
   * - phase loop frequency f (signed)
     - 29
   * - phase accumulator Theta
     - 32
   * - rotator index ring P, 4 entries of 10 bits
     - 40
   * - mode tags of the last 4 error pairs
     - 8
   * - symbol count modulo 16
     - 4
   * - e_rot of the last 4 symbols, at n mod 4
     - 128
   * - e_ff of the last 4 symbols, at n mod 4
     - 128
   * - decision ring, 16 entries at n mod 16
     - 160
   * - feedback taps b_1 to b_8
     - 320
   * - feed-forward taps, 32 complex
     - 1,280
   * - delay line, 42 complex samples
     - 1,344
   * - total
     - 3,937

A fresh context holds zeros (the level detector's fields included), tap 16
at one, every slicer gain at one, the LMS count at 1,023, A_p = 65,535 x 256, M_0 = M_1 = 5,184 x 2^10 and
R = 5,184. The context RAM has words of 512 bits, eight per
channel, in two fakeram7_64x256 tiles (64 words at eight channels, every
row). The 3,937 bits fill eight words with 159 bits spare.

Drain budget
~~~~~~~~~~~~

The stage swaps contexts one cycle after the first beat of a slot arrives.
The sweep of a slot's last pair starts one cycle before that swap and reads
the retired set from its third cycle on. Its writes land in the retired set
of its own channel: feed-forward taps at swap + 4 and swap + 7, feedback taps
at swap + 10, the decision at swap + 14, the errors at swap + 20 and the
phase loop at swap + 21. Every write goes to the working set if its channel is the working
channel and to the retired set otherwise, and an assertion checks that the
retired set is open and holds that channel.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - drain (``DRAIN_CYCLES``, one spare)
     - 22
   * - write-back
     - 8
   * - prefetch, with the read latency
     - 9
   * - total, of the 48-cycle slot
     - 39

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
   * - constant-modulus error and decision error power (squares, then
       scaling)
     - 2
     - 16 by 16
   * - rotator, and the back-rotation of the error
     - 4
     - 16 by 17
   * - slicer gain on the table entry (cosine and sine)
     - 2
     - 17 by 17
   * - total
     - 40
     -

The four rotator multipliers form the rotation of a symbol at S + 11 and
the back-rotation of its error at S + 19. All sweeps start at the same cycle
modulo 6, and 11 and 19 differ modulo 6, so no two uses meet, and an
assertion checks it. The feedback sum (32 products), the feedback update
(32) and the decision-directed detector (two) multiply by a 5-bit level,
the fourth-power detector and its lock input (five) and the frequency
term (two) multiply 8 by 8 bits,
and the loop gains are 4-bit mantissas, so none of them is counted. The
ring detector adds no multiplier: its thresholds times the mean are sums of
the shifted mean, and its weights apply as a 3-bit magnitude of shifted
terms. The counts are read from the RTL.

The two error multipliers square the slicer input at S + 14, square the
decision error at S + 16 and scale the slicer input at S + 17.

The two gain multipliers scale the table entry of the rotation at S + 10,
once per symbol. The back-rotation reads the bare entry.

Adder stages
~~~~~~~~~~~~

The lane sums and the output sum add four operands per stage, written as
one expression so that synthesis builds a carry-save row ahead of one
carry-propagate adder. The tap write-back adds the tap, the shifted update
and the rounding bit in one stage in the same way, and so do the slicer sum
(two products, the feedback term and the rounding constant) and the
phase accumulator (Theta, dP and 2 f). The gain update adds the two axes'
inner errors in one stage and the gain, the shifted step and the leak in
the next, then clamps in a third.

Ports to the derotator
----------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``o_foff_valid``
     - out
     - one offload post, at most one every six cycles
   * - ``o_foff_chan``
     - out
     - channel of the post
   * - ``o_foff_epoch``
     - out
     - epoch of the symbol that made the post
   * - ``o_foff``
     - out
     - signed 24 bit, increment of the derotator's F

At the top level the post passes the epoch gate and goes to the
derotator's ``i_foff_valid``, ``i_foff_chan`` and ``i_foff``.

Verification
------------

``make test-eq`` runs the unit testbench (``dv/unit/eq``) in the simulator
and in Verilator against a C model written from this note. Every decision
and offload post is compared with the model, and at the end of every drain
window the whole retired context (taps of both kinds, delay line, rings,
mode tags, count, averages, hold count, held flag and phase loop state) is
compared with the model's state of that channel, the fourth power Q, the
slicer gain ring and its tracking count included. Every lock post and the
carrier verdict that goes with it are compared with what the model gives at
that point, and the bench
checks the decision and post latencies of Sweep grid and latency. Eight
settings at two channels and two at eight drive the fixed mode schedule,
the saturations, the phase loop through every gear and through rotations
by 90, 180 and 270 degrees with carrier offsets and steps, the level-step
hold with the amplitude restore (setting 7 must see restore symbols and a
gain other than one: 120 and 8,836 symbols in its run), the ring-weighted
detector at 32- and 128-QAM with a forced fallback (setting 8 must see
ring updates and updates with f held: 18,160 and 809 in its run), and
restarts one and two cycles after an on-time token. ``make
test-eq-restart`` moves the restarts to 3 to 9 cycles after the token.
``make test-eq-thresh`` programs ``eq_enter`` above ``eq_exit`` on one
channel and checks that a figure between the two posts bad and never good
(18 such posts in the run). The settings and the counts that each run must reach are in the
testbench's notes.
``make mutant-eq`` sends every error write to the working set in a copy of
the stage and passes only if the bench then fails.

The rotator reads the derotator's table package, so a file list of the unit
alone must name ``rtl/derot/dh_derot_table_pkg.sv`` ahead of
``rtl/eq/eq.f``, which does not list it because the top level's list
already does. ``rtl/eq/eq.f`` lists the generated ``dh_eq_ring_pkg.sv``
after ``dh_eq_pkg.sv``; a file list that names the stage's files one by one
must add it.

``make test-eq-converge`` runs the C model alone, 20,000 symbols of
``EQ_CMA`` and then 30,000 of ``EQ_LMS`` on a noiseless signal with a 15%
echo one symbol behind, with the phase loop off, and requires a decision
error power at or below -40 dB of one level squared over the last 5,000
symbols for every order, linear and with feedback. It checks the step
sizes. With 32 forward taps in decision-feedback mode the one-symbol echo
is shared between a forward tap and b_1, a direction in which LMS moves
slowly, so 256-QAM with feedback ends near the bound, and one of eight
data sequences misses it (-39.1 dB). ``make test-eq-echo`` runs the long
profile of Echoes on the model alone, with a fallback to ``EQ_CMA`` in
mid-run, and requires 30 dB at 256-QAM with feedback in each of eight
sequences (37.66 to 38.24 dB). ``make test-eq-echo-loop`` does the same
with the phase loop closed (figures in Known limitations). ``make
eq-floor`` prints the lock figures of the Lock detector section and checks
nothing.

The top-level runs below were made on merges of this stage with the
derotator's offload and the AGC's level-step flag, from the tuning
registers' reset values, roll-off 0.15.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make test-tb-trace``
     - passes, 14,270 decisions equal to the model's (loops open, so the
       rotator stays at phase zero)
   * - ``make test-tb-closed``, ``make test-tb-closed-mirror``
     - pass, 16 of 16 channels at 43.3 to 44.0 dB
   * - the same runs with eight other transmitter seeds (four of each sign),
       a scratch copy of the testbench
     - 80 acquisitions in all, every one reaches LOCK.EQ_DD, 7 of 8 such
       runs pass (the eighth fails on the MER register check)
   * - ``make test-tb-pullin``
     - passes, 8 of 8 channels, LOCK.EQ_DD after 4,994 to 16,506 symbols
   * - 32- and 128-QAM at 6.92 and 1.74 MBaud, and 16- and 64-QAM at 1.74
       MBaud, +-12% and +-4,000 ppm, three seeds, a scratch copy of
       ``make test-tb-pullin``
     - 24 acquisitions, 22 reach transport-stream lock within 50,000
       symbols. The 128-QAM channel at 6.92 MBaud (-4,000 ppm, +12%) was
       restarted once and three times and locked after 77,454 and 124,080
       symbols in two of the three seeds. In one seed the 128-QAM channel at
       1.74 MBaud measured 20.1 dB at the slicer over the 4,096 decisions
       after its first packet against 38.5 dB in the MER register, while the
       equalizer's own figure rose only briefly (not analysed)
   * - ``make test-tb-agc-step`` to ``-4``, with the amplitude restore
     - pass, 128 steps of 20 dB on locked 16- and 256-QAM channels, linear
       and decision feedback: no lock event, no uncorrectable packet, at
       most 69 symbol errors in a step, and errors after the hold in 3 steps
       (28, 12 and 1). Before the restore ``-agc-step`` and ``-2`` failed (3
       and 8 uncorrectable packets, errors up to 340 and 230 symbols after
       the hold)
   * - ``make test-tb-loss``
     - passes, 224,455 decisions equal to the model's with the taps held
   * - ``make test-tb-stale-lms``, ``make test-tb-stale-post`` (with the
       channel-restart runs and the interpolator fix of the main branch)
     - pass, each new epoch of 128 restarts equal to the cold start
   * - ``make test-tb-echo``
     - fails, see Known limitations

Front-end time at the target conditions (256-QAM, 6.92 MBaud, +-4,000 ppm,
+-10%), in symbols from the channel's start to LOCK.EQ_DD, over the 80
acquisitions: median 8,543, 76 within 20,000. LOCK.EQ_DD follows the
channel's entry into PHASE by a median of 0 and at most 2,317 symbols,
because the narrow gear and the good posts come while the timing loop is
still in FREQ. The four beyond 20,000 symbols waited for LOCK.TIMING (its
third window, 24,868 and 25,059 symbols) or were restarted once at the FREQ
limit without LOCK.TIMING (34,724 symbols twice). On the tree without the
phase rotator the same ``make test-tb-closed`` gave a median of 25,743
symbols and 4 of 8 beyond 20,000.

Known limitations
-----------------

- The spread gate raises the detector's thresholds wherever the inner
  errors spread, so a level error that comes with a spread is held back.
  On a carrier ramp, in noise and past about 2 dB down, where a sent 5
  decided as 3 raises D, a step triggers later or not at all, and the AGC's
  flag or the tap update must then take it. The turn of the decisions keeps
  the ramp's lag out of V but not out of D. On the carrier ramp of ``make
  eq-step-ramp`` (64 seeds a row, no noise) the detector did not trigger
  at 256-, 64- or 16-QAM, nor at 256-QAM on a ramp 1.2 times as steep.
- A level step during a carrier ramp of the rate of ``test-tb-drift`` is
  often not ridden. On the model (``make eq-step-ramp``, 256-QAM, no
  noise, 32 runs a size, the step 5,000 symbols into the ramp) EQ_DD fell
  in 32 runs at 1 dB, 24 at 3 dB, 17 at 6 dB and 12 at 10 dB. A step below
  the AGC's flag is held only by the level detector, whose self-hold feeds
  the phase loop zero (Loop error mean). A flagged hold of 40 symbols with
  a jump of +1.06 dB and a return to -0.09 dB 33 symbols later, 7,000
  symbols into the ramp, lost EQ_DD in none of 16 runs at 256-, 64- and
  16-QAM.
- Level steps of 1.5 to 6 dB at 256-QAM miss the allowed transient on the
  model now and then, without an EQ_DD fall: over 128 steps each way per
  size (``eq_step steps 64``) 1 step of 1.5 dB down, 3 of 2 dB down, 1 of
  2 dB up (69 packets), 2 of 3 dB down and 3 of 6 dB down cost more than 4
  uncorrectable packets. Their causes were not traced. At -6 dB the inner error has
  no sign (a sent 1 and a sent 3 both decided as 1 err by half a level
  each way), so the self-restore cannot help.
- The detector still triggers on some noise bursts, and bursts still fall
  more often than with its triggers left out (``make eq-step-burst``, 32
  bursts a row, Level-step figures). At 256-QAM it triggers during 22 to
  32 of 32 bursts a row without echoes and on the in-span profile, at
  64-QAM during 5 to 24 and at 16-QAM during 0 to 10. At 18 and 24 dB
  EQ_DD falls after 26 and 7 bursts without echoes (10 and 0 without
  triggers) and after 25 and 11 on the in-span profile (10 and 0). One
  18 dB burst without echoes is not back 12,000 symbols after the burst
  (none with the triggers left out). At 12 dB every burst falls either
  way, but the return takes longer with the detector (worst 11,282 symbols
  without echoes against 611). The self-restores in a burst still move a,
  by up to 5.8 dB at 12 dB.
- On the model's 256-QAM long and far echo profiles the channel falls after
  most noise bursts and is often late, with the detector and without its
  triggers alike (``make eq-step-burst``, 26 to 32 bursts a row). EQ_DD
  falls on 26 of 28, 24 of 26 and 22 of 28 bursts of the long profile at
  12, 18 and 24 dB and on 30 of 30, 19 of 32 and 4 of 32 of the far
  profile, and is not back 12,000 symbols after the burst on 2, 6 and 3
  bursts of the long profile and on 0, 1 and 0 of the far profile. The model's long
  profile does not show the top-level gain of the kept feedback because
  its LMS stays near the figure of random decisions (Echoes) on the clean
  channel too, so its feedback taps hold little of the echo before a
  burst. Eight runs (seven of the long profile, one of the far) were not in
  ``EQ_LMS`` 2,000 symbols before their first burst and are left out. That
  cause was not traced.
- One frame-lock fall of 384 at 256-QAM on the model's clean channel
  (``make eq-fall``) left F at up to 12,338 between 3,000 and 4,000
  symbols after the fall, and EQ_DD fell again. Its cause was not traced.
- Tokens of an old epoch are not dropped in the stage. A symbol cancelled
  by a restart (see Restart) still leaves its decision with the old epoch
  for the demapper to discard, and its slicer input and decision are not
  specified.
- The stage relies on the samples of a channel alternating between on-time
  and midpoint. An assertion checks this within a slot, not across slots.
- At 128-QAM one EQ_DD rise of 30 acquisitions of ``make
  test-tb-lockdet-128`` fell again before LOCK.TS, in LMS around the phase
  detector's hand-over (Lock detector), so EQ_DD misses its false-lock
  rate there. Its cause was not traced.
- The 32-QAM figures of ``make test-tb-echo-orders`` in the table above are
  from the first build of the ring-weighted detector, whose 32-QAM burst
  channel missed LOCK.TS after its burst; with the plain scaling a = 2 it
  is back after 722 symbols.
- A noise burst that sends the phase loop to its wide gear also clears the
  feedback taps (Mode changes), and the channel then returns as from a
  blind start. Of the burst channels of the echo runs on transmitter seeds
  1 to 8 one did so (below). On the long profile at 256-QAM such a return, like
  every first acquisition there, depends on LMS converging from a
  constant-modulus output without decision structure, whose figure lies
  below ``eq_enter`` (Echoes).
- At 64- and 32-QAM a far-profile burst channel whose frame lock falls in
  the burst has clean decisions again about 1,400 symbols after it, but
  frame sync and the deinterleaver then take up to the 52 packets of the
  back-end note, 14,144 symbols at 64-QAM and 16,973 at 32-QAM, which
  exceeds the 12,000 symbols that the echo runs allow. ``make
  test-tb-echo-64`` (64-QAM, frame lock 6,500 and LOCK.TS about 12,200
  symbols after the burst) and ``make test-tb-echo-orders-seed-3`` (32-QAM)
  miss the limit this way, without a restart or a carrier lock event.
- Over transmitter seeds 1 to 8 of ``make test-tb-echo`` and ``make
  test-tb-echo-orders`` (seeds 5 to 8 with ``ECHO_SEEDS="5 6 7 8"``) and
  the CI seed of ``make test-tb-echo-64``, 31 of the 34 burst channels
  were back within 12,000 symbols (361 to 11,733) without a restart or a
  carrier lock event, and none was restarted. Two misses are the
  frame-sync returns above. On seed 8 of ``make test-tb-echo`` the
  long-profile burst channel was back after 10,468 symbols but with a
  carrier lock event. Its figure stayed near that of random decisions
  during the burst, so EQ_DD rose again inside the burst and LMS ran on
  the noise, the figure stayed there after it, the narrow gear was lost
  about 2,000 symbols after the burst, and the channel then acquired as
  from a blind start. A first acquisition on the long profile meets the
  same figure. A mend needs a lock rule at 256-QAM that a signal without
  decision structure cannot pass (Lock detector), which is not built.
- The frequency term's gain is a constant of the package, not a register.
- The context (3,937 bits) is held in two register sets of the context
  store. The stage's flip-flops were last counted by ``make synth`` on a
  build before the ring detector, the level detector, the narrow gear's
  entry and the loop error mean, which all add context and pipeline
  flip-flops: 13,663 flip-flops in the stage and 43,244 in the block
  against the 48,000 allowed, 40 multipliers wider than 8 by 8 in the
  stage and 80 in the block against 96, and a worst estimated setup slack
  of +63.1 ps. These figures do not describe this build.
- The gear thresholds come from floating-point models of the detector.
- The amplitude restore was measured at 6.92 MBaud only. At 1.74 MBaud
  (4.6 samples per symbol) the model left a few errors after the hold,
  because the AGC's ramp there still moves the gain by up to 1 dB.
- On the cross constellations a decision in a missing corner moves one
  axis to plus or minus C. At 32-QAM (C = 3) the restore skips such an axis
  (its error exceeds one level). The unit bench does not reach this case,
  and 32- and 128-QAM level steps were not run on the unit's model.
- 128-QAM does not acquire on the long echo profile in the model (0 of 16
  with either detector), and in the loop alone it does not lock at -20 dB of
  residual interference (Model decision). At the top level the linear
  long-profile channel of ``make test-tb-echo-128`` stays in PHASE at about
  20 dB, while the two decision-feedback ones reach LOCK.TS after 25,138
  and 25,120 symbols (MER 37.8 and 36.3 dB).
- The ring's settled check bounds the rate of change of the mean, not its
  error: after a 1 dB step the flag returns with the mean about 0.25 dB off.
- After a fallback f holds in the wide gear. If the carrier moved during the
  fallback the gear cannot turn narrow again and f stays held until a
  restart.
- The restore assumes that the channel was in LMS with correct decisions
  before the step. A hold in constant modulus makes no gain step.

1024-QAM
--------

The RTL does not carry 1024-QAM yet and treats order code 5 as 256-QAM.
The settings below were chosen on the C model
(``dv/unit/eq/eq_model.c``), which carries the order, with the study
program ``dv/unit/eq/eq_1024.c``, and they are what the RTL will take when
the order is built. A rail has 32 levels (plus or minus 1 to 31), so a
decision has 6 bits per rail. Every figure below names the make target that
measured it. None of these targets is part of ``make test``.

Scale
~~~~~

At 512 LSBs per level the AGC would need S = 682 x 256 = 174,592, which the
16-bit ``SETPOINT`` field cannot hold, and the peaks of shaped 1024-QAM
would sit about 0.4 dB under the 16-bit output limit (the AGC note's
256-QAM peak of 2.27 R, raised by the 0.3 dB higher peak-to-average ratio
of 1024-QAM), which leaves no room for echoes or for the out-of-window
test. We therefore carry 1024-QAM at 256 LSBs per level up to the
equalizer input and shift the feed-forward sum by 7 instead of 8
(y = sat16(Y >> 7)), so that the slicer keeps 512 LSBs per level and
everything behind the sum is unchanged. The slicer input peaks at 15,872 on
each axis.

.. list-table::
   :header-rows: 1

   * - Quantity
     - 1024-QAM
   * - E|a|^2, E|a|^4 in level units
     - 682, 650,628
   * - Built-in AGC setpoint S (E|a|^2 x 64)
     - 43,648, which gives A = 32,767 as at 256-QAM and B near 8 sqrt(S)
       = 1,671
   * - Equalizer input, slicer input
     - 256 and 512 LSBs per level
   * - MER reference power P_ref (MER register units)
     - 698,368

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Setting
     - 1024-QAM
     - 256-QAM, for comparison
   * - Largest level, corner limit C
     - 31, 31
     - 15, 15
   * - Feed-forward output shift
     - 7
     - 8
   * - Constant-modulus radius R
     - 15,264 (16 x 954.0)
     - 3,795
   * - Constant-modulus error shift c
     - 14
     - 12
   * - Overload modulus M (12 bits, 10 before)
     - 2,102
     - 539
   * - Constant-modulus step
     - 2^-20
     - 2^-18
   * - LMS entry step
     - 2^-17, until the hand-over
     - none
   * - LMS tracking step
     - 2^-18, from the hand-over on
     - 2^-16
   * - Hand-over of the phase detector and the step
     - after 1,023 LMS symbols and once F < 8,192 (half a level squared)
     - after 1,023 LMS symbols
   * - Lock figure weight W
     - floor(F / 2)
     - F
   * - LMS entry and fallback at the reset ``eq_enter``, ``eq_exit``
     - F < 24,576 (26.6 dB), F > 32,768 (25.3 dB)
     - F < 12,288 (23.6 dB), F > 16,384 (22.3 dB)
   * - Fourth-power detector q, p, a
     - 8, 6, 0
     - 7, 6, 0
   * - Gear shifts j_w, j_n, j_f
     - 0, 0, 0
     - 0, 0, 0
   * - Gear thresholds
     - 640 and 320 x 2^10, as every order
     - the same
   * - Decision-directed detector
     - Im(z conj(d)) >> 5, r = 0
     - Im(z conj(d)) >> 3, r = 0
   * - Decision-directed gain
     - ``CARRIER_GAIN_TRK`` reset (13, 13, 11, 20)
     - the same
   * - Hold count after a flagged token
     - 136, of which the last 96 restore
     - 136, of which the last 48 restore
   * - Levels that the restore reads
     - 1, 3 and 5
     - 1 and 3
   * - Gain steps: fast, slow, tracking
     - 2^-3 (h 96 to 49), 2^-5 (h 48 to 1), 2^-5
     - 2^-3, 2^-5, 2^-6

The constant-modulus error e = sat16((z g) >> 14) stays within 16 bits up
to the overload modulus. The decision-directed detector is shifted by two
more bits because E|d|^2 is four times that of 256-QAM, which keeps its
slope at 64 x 682 / 4 = 10,912 per radian, the slope that the reset gain
was set for. The fourth-power operands at q = 8 span the same range as at
256-QAM, and the locked mean of K is about 1,075 (below), so the gears keep
the bandwidths and thresholds of the square orders.

The switch from the entry step to the tracking step is the phase loop's
hand-over, so it needs no state beyond the LMS count and the figure that
the context already holds. At 1024-QAM the hand-over also waits for
F to fall below 8,192. Constant modulus leaves F near 11,000 (below), but
that value is the figure's ceiling, not a measure of the error. A slicer
error spread evenly over a decision cell gives 2/3 of a level squared
(F = 10,923) and a decision MER of 30.1 dB. Against the sent symbols 53%
(clean) to 84% (long profile) of the symbols are wrong at the end of
constant modulus (Blind acquisition, below). Handing over on the
count alone put the decision-directed detector on those decisions, and in
``make eq-1024-acquire`` the echo cases then fell back 88 to 97 times in 16
acquisitions against 0 to 4 with the settled rule. On the clean profile the
two rules settle about as often (at 37 dB 15 of 16 linear with either, and
14 and 11 of 16 with decision feedback, the count alone first).

The span ahead of the restore is 40 samples, the matched filter's. The
equalizer's own 32 samples are not waited for, because the restore changes
only the slicer gain, and the tap update still resumes at the end of the
136-sample hold with a clean regressor. The interpolator's 16 samples are
not waited for either, and the model has no interpolator, so the top level
must confirm that choice. A span of 56 samples, which waits for them, missed
the budget below in 3 of 112 noiseless steps. Level 5 moves by 0.6 of a
level at 1 dB of amplitude error, so the restore may read it, which gives it
twice the information of levels 1 and 3 alone.

Results
~~~~~~~

Every figure is over 16 seeds a case unless the table says otherwise. The
model runs use the symbol-level channel of the other model runs (clean, and
the top-level in-span and long profiles) and the level steps use
square-root raised-cosine shaping with roll-off 0.15 at two samples per
symbol.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Target
     - Make target
   * - F of constant modulus at 2^-20, mean over the last 10,000 of
       40,000 symbols, phase loop closed
     - 11,611 (11,047 to 12,001) clean, 11,737 at 37 dB, 11,859 and 11,974
       on the in-span profile; the 256-symbol average peaks at 16,444
     - below the entry, F < 24,576
     - ``make eq-1024-cma``
   * - Narrow gear reached in constant modulus, median
     - 1,540 symbols clean, 2,254 and 2,400 in-span
     -
     - ``make eq-1024-cma``
   * - Lowest F of a turning constellation, loop open, 37 dB
     - 11,539 at 3 x 10^-4 rad per symbol, 17,219 at 10^-3, 31,366 at 10^-2
     - the narrow-gear condition keeps these from posting good
     - ``make eq-1024-cma``
   * - LMS misadjustment at 37 dB, entry 2^-17, tracking 2^-18
     - 1.3% +- 0.3% clean, 1.1% +- 0.2% in-span, so 2.6 x 10^-6 of Es
     - with timing jitter at most 2.5 x 10^-5 of Es
     - ``make eq-1024-lms``
   * - The same at tracking 2^-16, 2^-17, 2^-19
     - 7.7%, 3.3% and 0.4% clean
     -
     - ``make eq-1024-lms``
   * - Noiseless error power, clean, tracking 2^-18 (2^-19)
     - 3.1 x 10^-7 of Es, -65.1 dB (-58.6 dB)
     - part of the -50 dB fixed error
     - ``make eq-1024-lms``
   * - Phase jitter at the reset decision-directed gain, 37 dB, clean
     - 0.085 degrees rms (highest seed 0.091), 16 linear and 14
       decision-feedback runs that reached the detector
     - at most 0.2 degrees
     - ``make eq-1024-phase``
   * - The same at half, double and a quarter of the gain
     - 0.055, 0.130 and 0.032 degrees
     -
     - ``make eq-1024-phase``
   * - Lock figure A / 2^10, wide gear, unlocked (carrier 7% or 10% Rs,
       beyond the range of f), noiseless, 37 dB and 20 dB (the stated worst
       case of -20 dB of residual interference), clean and in-span
     - mean -88 to -10, spread at most 61, highest 252
     - ``GEAR_ENTER`` 640 at least 3 spreads above the mean
     - ``make eq-1024-gears``
   * - Lock figure A / 2^10, narrow gear, locked, the same levels
     - mean 1,024 (20 dB) to 1,075 (clean), spread at most 58, lowest 816
     - ``GEAR_EXIT`` 320 at least 4 spreads below the mean
     - ``make eq-1024-gears``
   * - Blind acquisition, clean, 0.5% Rs, 40,000 symbols
     - LMS in 16 of 16 (median 1,476 to 1,504, latest 3,576 symbols); F
       below 4,096 in 15 of 16 linear and 11 of 16 decision feedback at
       37 dB, 16 and 15 of 16 noiseless
     - front end within 20,000 symbols
     - ``make eq-1024-acquire``
   * - Blind acquisition, in-span and long profiles, +-3% Rs
     - LMS in 16 of 16, F below 4,096 in 1 of 16 (in-span, linear, 37 dB)
       and 0 of 16 in the other seven cases. The MER on the decisions ends
       at 29.6 to 30.1 dB, the ceiling of F, and against the sent symbols
       at 15.0 to 17.1 dB (medians)
     - MER of the echo note, front end within 20,000 symbols
     - ``make eq-1024-acquire``

The spread is one standard deviation of the figure sampled every 64 symbols
from symbol 10,000 to 40,000. The gear rule holds with a wide margin: the entry threshold lies at least
10 spreads above every unlocked mean and the exit threshold at least 12
spreads below every locked mean. The misadjustment and the phase jitter
together take 4.8 x 10^-6 of Es at 37 dB (phase jitter of 0.085 degrees is
2.2 x 10^-6). Timing jitter is not in the model, so the misadjustment and timing
share is checked for its misadjustment part only.

The tracking step 2^-16 and 2^-17 also meet the share, but an entry step of
2^-16 left a higher error power after it than 2^-17 did (3.0 x 10^-4
against 2.0 x 10^-4 of Es at a tracking step of 2^-17), so the entry step is
2^-17 and the tracking step one shift smaller. The misadjustment is read
from a second run of the same seed at the tracking shift plus 2, taking
M to scale with the step, and the runs have the phase loop open and no
carrier offset.

Blind acquisition
~~~~~~~~~~~~~~~~~

``make eq-1024-handover`` traces the acquisition against the sent symbols.
Each run has 12,000 symbols of constant modulus and then 28,000 of LMS, both
forced, so that every run enters LMS at the same point. It covers 16 seeds a
case on the clean, in-span and long profiles, in both modes, at 37 dB and
noiseless. Over windows of 1,024 symbols it reports the MER against the sent
symbols, the MER left once the phase of each block of 32 symbols is removed
(the rest below, which holds the taps' error, misadjustment and noise), the
rms of those block phases (the jitter, whose floor from the measurement
itself is about 0.3 degrees) and the share of wrong symbols. The variants
are:

- the model as built,
- no carrier offset, loop closed,
- phase given: no carrier offset and the loop open, so the rotator holds
  the true phase,
- taps frozen in LMS (step 2^-31), with the loop as built and with the
  phase given,
- decisions given: in LMS the sent symbol, turned to the quadrant found at
  the end of constant modulus, replaces the slicer's decision.

.. list-table:: ``make eq-1024-handover``, 37 dB, medians over 16 seeds, settled is F below 4,096 after 28,000 LMS symbols
   :header-rows: 1

   * - Variant
     - Profile
     - End of constant modulus: MER, rest, jitter, wrong symbols
     - Settled, linear and decision feedback
   * - As built
     - clean
     - 24.7 dB, 26.9 dB, 2.0 degrees, 53%
     - 15 and 12 of 16
   * - As built
     - in-span
     - 22.9 dB, 24.8 dB, 2.5 degrees, 66%
     - 3 and 2 of 16
   * - As built
     - long
     - 19.4 dB, 20.2 dB, 2.5 degrees, 84%
     - 0 and 0 of 16
   * - No carrier offset
     - in-span
     - 22.9 dB, 24.9 dB, 2.5 degrees, 66%
     - 5 and 2 of 16
   * - Phase given
     - clean
     - 27.3 dB, 27.4 dB, 0.3 degrees, 35%
     - 16 and 16 of 16
   * - Phase given
     - in-span
     - 24.3 dB, 25.3 dB, 0.4 degrees, 61%
     - 8 and 7 of 16
   * - Phase given
     - long
     - 20.0 dB, 20.4 dB, 0.7 degrees, 83%
     - 0 and 0 of 16
   * - Taps frozen, either phase
     - every profile
     - as the row without frozen taps
     - 0 of 16 in every case
   * - Decisions given
     - clean
     - as built
     - 9 and 9 of 16 (16 and 16 noiseless)
   * - Decisions given
     - in-span
     - as built
     - 6 and 6 of 16 (16 and 16 noiseless)
   * - Decisions given
     - long
     - as built
     - 0 and 1 of 16 (0 and 13 noiseless)

The miss has four causes, which hold one another in place:

- F cannot see how far the equalizer is from lock. At the end of constant
  modulus more than half of the symbols are wrong on every profile, while
  F sits near its ceiling (11,500 to 14,200), below the LMS entry threshold
  of 24,576. The sequencer therefore enters LMS as soon as the narrow gear
  is reached, however far constant modulus has got. The decision MER that
  ``make eq-1024-acquire`` gives for the echo cases (29.6 to 30.1 dB) is the
  same ceiling. Against the sent symbols those runs end at 15.0 to 17.1 dB
  (medians), 12.9 dB in the worst run.
- Constant modulus at 2^-20 leaves too much error for LMS at this order.
  With the phase given it ends at 27.3, 24.3 and 20.0 dB (rest) on the three
  profiles. In ``make eq-1024-depth`` (40,000 symbols of constant modulus at
  37 dB, 16 seeds) with the phase given, smaller steps lower the rest on the
  clean profile (32.1 to 34.2 dB at 2^-22). The in-span profile reaches only
  27.5 dB (30.0 dB rest) after 40,000 symbols with 2^-20 followed by 2^-22,
  and the long profile stays between 20.8 and 21.8 dB (rest) at every step
  and schedule from 2^-20 to 2^-23. With the decisions given, a linear
  equalizer on the long profile reaches only 22.5 dB (rest), so on that
  profile the 32 forward taps set the limit, not the step.
- The fourth-power narrow gear adds 2.0 to 2.5 degrees rms of jitter,
  against 0.3 degrees with the phase given, which costs 0.6 to 2.6 dB at
  the end of constant modulus. Two shifts slower (j_n = 2) it gives 0.7
  to 1.5 degrees (``make eq-1024-depth``). The carrier offset of 3% Rs is
  not a cause, since without it the in-span cases settle about as rarely.
- LMS does not pull in on its own decisions from there, and the hand-over
  cannot come. With the phase given LMS settles in 8 and 7 of 16 in-span
  runs and in none on the long profile. With the taps frozen, F and the MER
  stay where constant modulus left them, and LMS at the entry step does no
  better on the in-span profile (MER 22.1 to 23.4 dB 4,096 symbols into
  LMS). The taps do move. By the end of the in-span runs at 37 dB they have
  moved by -23 dB of their norm since LMS started, more than in the clean
  runs that settle (-30 and -31 dB), while the MER falls to 20.1 dB (linear)
  and 18.1 dB (decision feedback), so LMS on those decisions walks the taps
  away. With the decisions given, the in-span rest rises from 24.8 to 32.7
  dB within 2,048 LMS symbols, so the wrong decisions are what stop LMS. The
  hand-over then needs F below 8,192, half a level squared, which the
  fourth-power gear alone prevents at 37 dB, because 1.5 degrees rms of
  phase error gives that error even with perfect taps. With the decisions
  given, F is the true error (15,700 to 28,900 in-span) and only 6 of 16
  runs hand over at 37 dB, all 16 noiseless. The clean runs as built hand
  over because their wrong decisions keep F below the true error.

We tried two remedies on the model, over the same seeds. Both stay study
builds and change nothing at the other orders.

- Stop-and-go start (``STOP_GO_1024``). In LMS before the hand-over, the
  decision-directed error of a rail updates the taps only where it has the
  sign of the constant-modulus error on that rail, and is zero otherwise.
  The stage computes both errors already, so the logic is one sign
  comparison per rail.
- The same with the narrow gear two shifts slower (j_n = 2), against the
  jitter.

.. list-table:: ``make eq-1024-acquire``, 16 seeds a case, sequencer, 40,000 symbols, 37 dB
   :header-rows: 1

   * - Start
     - Profile, mode
     - Settled (noiseless)
     - Settling symbol, median and latest
     - Fallbacks
     - MER against the sent symbols at the end, lowest and median
   * - As built
     - clean, linear
     - 15 (16) of 16
     - 4,411, 7,931
     - 2
     - 9.5, 36.8 dB
   * - As built
     - clean, feedback
     - 11 (15) of 16
     - 4,463, 8,101
     - 2
     - 9.6, 36.7 dB
   * - As built
     - in-span, linear
     - 1 (0) of 16
     - 26,274
     - 3
     - 15.6, 17.1 dB
   * - As built
     - in-span, feedback
     - 0 (0) of 16
     -
     - 4
     - 14.0, 15.9 dB
   * - As built
     - long, either mode
     - 0 (0) of 16
     -
     - 3 and 4
     - 12.9 to 15.9 dB
   * - Stop-and-go
     - clean, linear
     - 15 (16) of 16
     - 4,926, 8,490
     - 2
     - 24.2, 36.8 dB
   * - Stop-and-go
     - clean, feedback
     - 15 (16) of 16
     - 5,192, 13,344
     - 2
     - 9.5, 36.8 dB
   * - Stop-and-go
     - in-span, linear
     - 13 (16) of 16
     - 34,700, 38,810
     - 3
     - 23.4, 35.9 dB
   * - Stop-and-go
     - in-span, feedback
     - 16 (16) of 16
     - 27,964, 37,809
     - 3
     - 36.3, 36.6 dB
   * - Stop-and-go
     - long, either mode
     - 0 (0) of 16
     -
     - 5 and 3
     - 18.0 to 20.3 dB
   * - Stop-and-go, j_n = 2
     - clean, linear
     - 15 (16) of 16
     - 7,546, 39,548
     - 80
     - 9.5, 36.8 dB
   * - Stop-and-go, j_n = 2
     - clean, feedback
     - 15 (16) of 16
     - 7,356, 30,734
     - 58
     - 9.6, 36.8 dB
   * - Stop-and-go, j_n = 2
     - in-span, linear
     - 16 (15) of 16
     - 23,786, 29,619
     - 31
     - 35.6, 36.0 dB
   * - Stop-and-go, j_n = 2
     - in-span, feedback
     - 16 (16) of 16
     - 19,174, 21,633
     - 31
     - 36.2, 36.6 dB
   * - Stop-and-go, j_n = 2
     - long, either mode
     - 0 (0) of 16
     -
     - 26 and 25
     - 19.7 to 21.5 dB

A run whose lowest MER is near 9.5 dB ended in constant modulus after a
fallback. The trace shows the same picture without the sequencer: with the
stop-and-go start 16 and 15 of 16 in-span runs settle at 37 dB (linear and
decision feedback) and 16 of 16 noiseless, but the in-span MER 4,096
symbols into LMS is still 23.6 dB, so the start is slow.

We keep the stop-and-go start for the order, because it is the only change
tried that lets LMS pull in on the in-span profile, and it also lifts the
clean decision-feedback case from 11 to 15 of 16. It is not yet the
model's setting. It misses the front end's 20,000 symbols (in-span median
28,000 to 35,000), and the long profile does not acquire with it. The
slower narrow gear shortens the in-span acquisition but falls back 25 to
91 times in 16 runs against 0 to 5, and the cause of those fallbacks was
not traced, so it is not taken. Nothing tried reaches the long profile,
whose blind start is bounded by the linear section (22.5 dB with the
decisions given). Running the feedback section during the start or
reaching further with the forward taps would address it, which was
reasoned, not tried.

Level steps
~~~~~~~~~~~

``make eq-1024-step`` runs four 20 dB steps a run (up and down in turn,
between input RMS levels of 600 and 6,000) on channels that hold LMS, over
16 seeds, with the AGC's step and gear rules of the AGC note in floating
point. A decision is wrong when no quarter turn of the sent point matches
it, since the differential decoding makes a slip cost one symbol. The wrong
symbols of a step are split four ways:

- detection, a symbol whose centre sample left the AGC before its first
  correction,
- span, a later symbol held before the restore,
- restore, a symbol of the last 96 samples of the hold,
- after, a symbol after the hold.

Steps on a channel with more than 10 wrong decisions in the 1,000 symbols
before the step are skipped and counted, so the number of steps differs
between cases. The program also takes the amplitude error at the slicer
against the sent symbols, over the last 16 held symbols and in blocks of
32 symbols after the hold, relative to the 256 symbols before the step,
and the AGC's own gain error after each correction. The distributions of
these errors have long tails, so the tables give the median and the 90th
percentile of their magnitude.

.. list-table:: ``make eq-1024-step``, restore as built, 16 seeds
   :header-rows: 1

   * - Case
     - Steps
     - Wrong, mean (max)
     - Over 76
     - Detection, span, restore, after, mean (max)
     - Skipped
   * - linear, noiseless
     - 60
     - 38.3 (76)
     - 0
     - 13.1 (18), 20.4 (34), 2.9 (18), 2.0 (24)
     - 4
   * - feedback, noiseless
     - 52
     - 39.0 (76)
     - 0
     - 13.2 (18), 21.1 (34), 2.8 (20), 1.9 (23)
     - 12
   * - linear, 37 dB
     - 50
     - 172.0 (1,444)
     - 35
     - 13.0 (17), 21.1 (34), 13.7 (39), 124.2 (1,362)
     - 14
   * - feedback, 37 dB
     - 27
     - 183.4 (1,460)
     - 20
     - 12.7 (17), 21.1 (34), 14.6 (39), 135.0 (1,378)
     - 37

.. list-table:: ``make eq-1024-step``, amplitude errors with the restore as built, linear, magnitude median and 90th percentile
   :header-rows: 1

   * - Error
     - Noiseless
     - 37 dB
   * - AGC after its first correction
     - 0.64 and 1.40 dB (largest 3.25 dB in either mode)
     - 0.60 and 1.46 dB
   * - AGC after its second correction
     - 0.29 and 0.72 dB (largest 1.38 dB)
     - 0.32 and 0.71 dB
   * - AGC moves after the last held decision, about three a step
     - 0.08 and 0.24 dB (largest 0.49 dB)
     - 0.09 and 0.24 dB
   * - Slicer, last 16 held symbols
     - 0.06 and 0.13 dB
     - 0.22 and 0.43 dB
   * - Slicer, first 256 symbols after the hold
     - 0.04 and 0.13 dB
     - 0.12 and 0.29 dB

The flag lasts at most 87 samples, and the hold ends at most 115 symbols
after the step. The miss has three parts.

- Detection and the span do not change with the noise. They take 13 and
  21 symbols on average and up to 48 together (a step down on seed 6), so
  in the worst step the restore and what follows have 28 of the 76 symbols
  left. The span is set by the AGC's flag of up to 87 samples and by its second
  correction, whose 64-sample window leaves up to 1.38 dB. We did not
  change the AGC on the model.
- Under noise the restore cannot estimate the amplitude closely enough.
  At 37 dB the noise is 0.26 of a level rms on each rail, and an error of
  0.1 dB moves level 29 by a third of a level, so outer decisions already
  fail at a few percent and the amplitude must be held to about 0.05 dB.
  Levels 1, 3 and 5 are 3 of the 16 levels of a rail, and over the 48
  symbols of the restore they carry a sum of squared levels near 210,
  which bounds the estimate at about 0.16 dB rms at 37 dB. The tracking
  step of 2^-5 on the same levels keeps a spread of the same size. The
  measured errors (0.22 dB median at the end of the hold, 0.12 dB after)
  agree, and most wrong symbols of a noisy step come after the hold. The
  AGC adds to this, since an update of its gain just before the hold ends
  at the slicer reaches the slicer after it (0.9 dB in the noiseless step
  of seed 7 described below).
- The restore can run away. It reads levels up to L and cannot tell a
  point of level L + 2 that was decided as L. Once the gain is low by more
  than (L + 1) / (L + 2), 1.3 dB for L = 5, those points read as too large
  and the gain falls to its clamp of one half. In the first step of seed 13
  at 37 dB the fast restore's noise took the gain from 1.0 to 0.86 in
  six symbols and then down to the clamp, about -4 dB at the end of the
  hold. That step alone gave 1,444 (linear) and 1,460 (decision feedback)
  wrong symbols, and the channel did not fall back within the 1,500
  symbols counted.

We tried two remedies over the same seeds. Both are study builds of the
model's constants (``GAIN_SLOW_INNER_1024``, ``GAIN_TRACK_INNER_1024``,
``GAIN_TRACK_1024`` and ``RESTORE_SAMPLES_1024``).

- Amplitude from more levels. The fast restore keeps levels 1 to 5 at
  2^-3, while the slow restore and the tracking read further out with a
  smaller step, since a step of 2^-k over levels up to L moves the gain by
  about 2^-k times the mean level read. With the first set (slow restore
  to level 11, tracking on every level at 2^-9) the tracking stalled in
  noiseless steps with errors up to 0.83 dB after the hold, beyond the
  edge of 0.27 dB that the rule above gives for L = 31, so two sets with
  lower L were run as well (tracking to 15 and to 9 at 2^-7).
- A longer average. The restore runs over 192 samples instead of 96 and
  the tracking at 2^-7 instead of 2^-5, on levels 1 to 5.

.. list-table:: ``make eq-1024-step``, 16 seeds a case, steps over the budget of 76 (steps counted)
   :header-rows: 1

   * - Restore
     - Linear, noiseless
     - Feedback, noiseless
     - Linear, 37 dB
     - Feedback, 37 dB
   * - 1024-QAM as built
     - 0 of 60, worst 76
     - 0 of 52, worst 76
     - 35 of 50
     - 20 of 27
   * - Other orders' restore and span
     - 9 of 58, worst 1,075
     - 7 of 50, worst 972
     - 35 of 52
     - 17 of 30
   * - Slow to 11, tracking every level at 2^-9
     - 3 of 60, worst 215
     - 2 of 52, worst 92
     - 6 of 52
     - 3 of 28
   * - Slow to 9, tracking to 15 at 2^-7
     - 2 of 60, worst 100
     - 1 of 52, worst 77
     - 3 of 49
     - 3 of 29
   * - Slow to 9, tracking to 9 at 2^-7
     - 1 of 60, worst 82
     - 1 of 52, worst 84
     - 8 of 51
     - 6 of 29
   * - Restore over 192 samples, tracking at 2^-7
     - 1 of 60, worst 77
     - 1 of 52, worst 79
     - 23 of 56
     - 18 of 37

With the tracking to level 15 the slicer error at 37 dB falls to 0.12 dB
median at the end of the hold and 0.05 dB after it (0.32 and 0.15 dB at
the 90th percentile), and the wrong symbols after the hold to 40.5 and
70.9 on average. The first step of seed 13 still runs away with every
remedy, since none changes the fast restore, and it is the worst step of
each noisy case (1,399 to 1,462 wrong symbols). The longer average lowers
the errors after the hold (87.5 against 124.2 on average, linear) but
doubles those of the restore (29.2 against 13.7, 87 at most).

None of these remedies meets the budget in all four cases. The amplitude
from more levels is the direction to keep: tracking to level 15 cuts the
noisy steps over the budget from 35 of 50 to 3 of 49 (linear) and from 20
of 27 to 3 of 29 (decision feedback). It costs the noiseless cases 2 of 60
and 1 of 52 steps over. In the worse of them (seed 7, linear, a step down)
the AGC's update after its second correction moved the gain by 0.9 dB as
the hold ended, past the runaway edge of 0.53 dB for L = 15, and the
tracking needed about 130 symbols to return, with 78 wrong symbols after
the hold.

We then shortened the AGC's part and bounded the restore, on the model
with the 1,024-step rotator. ``make eq-1024-step-agc`` runs the same 16 seeds and steps with study builds of
the AGC rules in ``eq_1024.c`` (``AGC_AT_SAMPLE``, ``AGC_UP_COUNT``,
``AGC_POOL``, ``AGC_SETTLE_COUNT``, ``AGC_RAMP_LIMIT``) and of the model's
slicer gain bounds (``GAIN_MIN_1024``, ``GAIN_MAX_1024``). With the AGC
note's rules the first correction comes 19.7 samples after the step on
average and the flag lasts 76 samples, most of them for the 64-sample
window of the second correction. The variants are:

- Jump at the sample. The step jump is taken at the sample that completes
  its rule (the 8th sample of a step up in the step window, the 16th low
  sample of a step down) instead of at the next slot end.
- 16 samples before the jump of a step up, instead of 8.
- Pooled second correction. The step window keeps summing from the
  detection through SETTLE, and the gear update that ends the flag is
  taken once the short window holds 32 samples, with the error of the
  whole step window (40 to 78 samples) as a full correction. A ramp update
  after a step jump then moves the gain by at most 0.25 dB.
- Bounded restore. At 1024-QAM the slicer gain is kept between 225,703
  and 304,469 (plus and minus 1.3 dB) instead of one half and just under
  two, with the slow restore to level 9 and the tracking to level 15 at
  2^-7 (the level set above). 1.3 dB is the runaway edge of the fast
  restore on levels up to 5.

.. list-table:: ``make eq-1024-step-agc``, 16 seeds a case, steps over the budget of 76 (steps counted)
   :header-rows: 1

   * - Variant
     - Linear, noiseless
     - Feedback, noiseless
     - Linear, 37 dB
     - Feedback, 37 dB
   * - Jump at the sample
     - 0 of 60, worst 76
     - 1 of 52, worst 79
     - 39 of 49
     - 19 of 27
   * - 16 samples before a step-up jump
     - 0 of 60, worst 76
     - 0 of 52, worst 76
     - 35 of 50
     - 21 of 30
   * - Pooled second correction
     - 0 of 60, worst 61
     - 0 of 52, worst 52
     - 29 of 50
     - 19 of 31
   * - Bounded restore
     - 1 of 60, worst 77
     - 1 of 52, worst 77
     - 1 of 52, worst 408
     - 2 of 32, worst 644
   * - Pooled, tracking to 15, not bounded
     - 0 of 60, worst 55
     - 0 of 52, worst 47
     - 1 of 52, worst 1,347
     - 1 of 32, worst 815
   * - Pooled and bounded
     - 0 of 60, worst 55
     - 0 of 52, worst 45
     - 0 of 52, worst 65
     - 0 of 32, worst 62
   * - Pooled and bounded, jump at the sample
     - 0 of 60, worst 56
     - 0 of 52, worst 46
     - 0 of 52, worst 66
     - 0 of 32, worst 64

.. list-table:: ``make eq-1024-step-agc``, pooled and bounded, wrong symbols a step, mean (max)
   :header-rows: 1

   * - Case
     - Steps
     - Wrong
     - Detection, span, restore, after
     - Flag, samples
   * - linear, noiseless
     - 60
     - 27.9 (55)
     - 13.1 (18), 11.6 (18), 3.3 (24), 0.0 (1)
     - 44.1
   * - feedback, noiseless
     - 52
     - 28.2 (45)
     - 13.3 (18), 12.0 (18), 3.0 (12), 0.0 (0)
     - 44.5
   * - linear, 37 dB
     - 52
     - 40.2 (65)
     - 13.0 (19), 11.7 (18), 10.9 (31), 4.6 (17)
     - 43.9
   * - feedback, 37 dB
     - 32
     - 39.8 (62)
     - 12.9 (19), 11.8 (18), 11.5 (31), 3.7 (10)
     - 44.1

What the runs show:

- Moving the first correction only trades detection against the span. The
  jump at the sample brings it to 12.1 samples after the step and detection
  from 13.1 to 9.2 wrong symbols (linear, noiseless), but it rests on fewer
  samples (0.76 dB median and 1.96 dB at the 90th percentile, against 0.64
  and 1.40 dB), and the span rises from 20.4 to 26.0. Waiting for 16
  samples lowers the error to 0.54 and 1.26 dB, while detection rises to
  15.1 and the span falls to 19.1. With the pooled correction the jump at
  the sample again moves 4 symbols from detection to the span. The first
  correction was not improved.
- The span is what the AGC can give up. The pooled correction ends the
  flag after 44 samples instead of 76 and halves the span (11.6 against
  20.4 on average, 18 against 34 at most), while the second correction's
  error rises only from 0.29 to 0.42 dB median (0.72 to 0.82 dB at the 90th
  percentile, 1.32 dB at most), since its window starts at the detection.
- The AGC's ramp must not move the gain much after the hold. In the two
  large misses of the bounded restore (seed 6, a step down, 408 and 644
  wrong symbols at 37 dB), traced in the linear case, the AGC's first ramp
  update after the flag moved the gain by 1.0 dB as the hold ended, after
  the restore had taken up the second correction's error, and the tracking
  to level 15 ran away. Its 128-sample window had read the power 1.1 dB
  low. A study build of the pooled correction without the ramp limit, not
  kept, did the same on the next step of seed 6 (0.92 dB from a window
  1.4 dB low, 1,130 wrong symbols). With the limit the moves after the
  hold stay within 0.25 dB. The other three misses of the bounded restore
  (77, 77 and 79) carry 30 to 32 wrong symbols in the span.
- The bound stops the runaway. Without it the first step of seed 13 still
  ran away at 37 dB (slicer 1.6 dB low at the end of the hold, 1,347 and
  815 wrong symbols). With it the slicer ends the hold at most 0.54 dB
  off (0.09 dB median at 37 dB).

We choose the pooled second correction with the limited ramp and the
bounded restore. It is the only variant with no step over the budget in
the four cases (196 steps, worst 65), and the jump at the sample adds
nothing to it. The choice was made after seeing these results on the same
16 seeds, which were also used to find the causes, so the last four runs
of ``make eq-1024-step-agc`` repeat it and the model as built on seeds 17
to 48, which took no part in it.

.. list-table:: ``make eq-1024-step-agc``, fresh seeds, 16 a row, steps over the budget of 76 (steps counted)
   :header-rows: 1

   * - Seeds, model
     - Linear, noiseless
     - Feedback, noiseless
     - Linear, 37 dB
     - Feedback, 37 dB
   * - 17 to 32, as built
     - 1 of 56, worst 90
     - 2 of 56, worst 88
     - 46 of 54
     - 28 of 34
   * - 17 to 32, pooled and bounded
     - 0 of 56, worst 56
     - 0 of 56, worst 47
     - 1 of 56, worst 92
     - 2 of 36, worst 615
   * - 33 to 48, as built
     - 1 of 64, worst 77
     - 1 of 64, worst 85
     - 45 of 55
     - 17 of 24
   * - 33 to 48, pooled and bounded
     - 0 of 64, worst 47
     - 0 of 64, worst 48
     - 0 of 56, worst 74
     - 0 of 28, worst 66

No remedy therefore meets the budget in every step. Over the 48 seeds the
chosen one misses 3 of 260 steps at 37 dB (1 of 164 linear, 2 of 96
decision feedback, worst 615) and none of 352 noiseless steps, against
136 of 167 noisy steps as built on seeds 17 to 48. These are the best figures reached. The three
misses are steps down, where the restore itself ends far off (28 to 41
wrong symbols in the restore, the slicer 0.74 to 1.41 dB low at the end
of the hold). We traced the worst (seed 29, decision feedback). The AGC
left the gain 0.68 dB low, the fast restore ended near where it started
under the noise, and the slow restore on levels up to 9 then took the
slicer gain down by 0.9 dB instead of up. At 0.68 dB low and 0.26 of a
level of noise, level 11 lands below the boundary at 10 in about a quarter
of its symbols and is read as a level 9 that is too large, which is
beyond the slow restore's edge. The two misses of seed 23 were not traced.
A study build with the slow restore on levels up to 5, not kept, missed
more (3 and 3 noisy steps on seeds 17 to 32, 3 and 5 on seeds 33 to 48).

The chosen variant is not yet the model's setting: the model's defaults
and the figures of ``make eq-1024-step`` are unchanged, and the AGC rules
exist only in the study's floating-point AGC. The AGC note (1024-QAM)
states the AGC changes. On the equalizer side the RTL needs, for order 5,
the two bounds of the slicer gain and the level limits 9 and 15 of the
slow restore and the tracking with its step of 2^-7, all constants of the
order.

Every step skipped in the chosen runs belongs to a run that had not
settled in LMS before its first step (seed 9 linear noiseless, seeds 5, 9
and 10 linear at 37 dB, 2, 5 and 7 feedback noiseless, and 8 of the 16
seeds feedback at 37 dB), so the feedback case at 37 dB rests on 8 seeds.
The runs counted 0, 1, 1 and 2 fallbacks after the first step (linear and
feedback, noiseless and 37 dB), none of which cost a step its budget or
the next step its lock. Their cause was not traced.

Context and RAM
~~~~~~~~~~~~~~~

The decision ring grows from 5 to 6 bits per rail, 160 to 192 bits. No
other field of ``eq_ctx_t`` changes: the hold count keeps 8 bits (136), the
entry step and the settled hand-over use the LMS count and A_p that the
context holds, and no tap is widened, because the noiseless floor at the
tracking step is -65.1 dB with the present 20-bit taps (-58.6 dB at 2^-19,
where update rounding starts to show).

.. list-table::
   :header-rows: 1

   * - Item
     - Release 1.0
     - With 1024-QAM
   * - ``eq_ctx_t``
     - 3,937 bits
     - 3,969 bits
   * - Words of 512 bits per channel
     - 8
     - 8 (127 bits spare)
   * - Drain, write-back, prefetch
     - 22 + 8 + 9 = 39 of 48 cycles
     - 39 of 48 cycles
   * - RAM
     - two fakeram7_64x256 tiles, 64 words at eight channels
     - the same

The word is kept at 512 bits. With the drain window of 22 cycles, W may be
at most 12 words, so the word must hold at least 314 bits; 256-bit words
(15 of them) would need 53 cycles. This assumes that the 1024-QAM logic adds
no stage to the drain window.

Open points
~~~~~~~~~~~

- Blind acquisition on the echo profiles still misses at 1024-QAM (Blind
  acquisition, above). The stop-and-go start reaches tracking on the
  in-span profile, but after a median of 28,000 to 35,000 symbols at
  37 dB against the front end's 20,000, and nothing tried reaches the long
  profile. Earlier scratch builds of the model, not kept, tried
  constant-modulus steps of 2^-21 and 2^-22, the narrow gear slowed by one
  to four shifts, a hand-over threshold of 10,240, a lock-figure weight of
  one (16 seeds each in the acquisition run), entry steps of 2^-13 to
  2^-15, a decision-directed detector on the inner points, tap updates
  limited to decisions with an error below a half or a quarter of a
  level, the phase held in LMS before the hand-over, and the
  constant-modulus error added to the decision-directed one (three or four
  seeds each). None of them fixed it.
- F cannot tell a 1024-QAM channel at 20 dB from one at 30 dB, since it
  stops near 10,923 once the slicer error fills a decision cell. The
  sequencer's LMS entry and its fallback read F, so a 1024-QAM channel
  enters LMS unready and a lost one need not fall back (the level step of
  seed 13 did not within 1,500 symbols). A figure that does not saturate
  there was not studied.
- The level-step budget is not met in every step at 37 dB. With the
  AGC's pooled second correction and limited ramp and the bounded restore
  (Level steps, above), which neither the model's defaults nor the RTL
  carry, 3 of 260 noisy steps on the model with the 1,024-step rotator over 48 seeds miss it (worst 615), because
  the restore cannot always estimate the amplitude under the noise. No
  remedy for that was tried. The largest error of the pooled
  second correction seen (1.32 dB) already lies beyond the bound of
  1.3 dB, and the slicer leaves any excess to the taps and the AGC's ramp.
- The level-step study runs at two samples per symbol with 16 samples per
  AGC slot (D = 1). D = 2 and D = 4, the interpolator and a restore that
  reads the AGC's own gain moves (passed with the tokens) were not run.
- Most steps skipped as built, and every one in the chosen runs, belong to
  runs that had not settled in LMS before their first step. As built, a
  few more followed a step after which the channel fell back (seed 6 at
  37 dB, and seed 13 with decision feedback).
- On a model build with a 4,096-step rotator, which the RTL does not carry,
  the noiseless level steps as built missed the budget of 76 wrong symbols
  by two symbols in one step of each mode (Level steps), where the
  1,024-step rotator met it with no margin. The cause was not traced.
- The tap time constant at the tracking step is about 2^19 / 682 = 770
  symbols, twice the 385 that the offload rule assumed, and the budget at
  1024-QAM is tighter. By the offload rule's arithmetic the total offload
  shift s at 1024-QAM would have to be at least 15 to keep a -15 dB echo tap
  4 symbols out 45 dB under the main path. This was not run.
- The rotator's 10-bit index leaves up to 0.18 degrees of phase error
  (0.10 degrees rms) while the phase turns, -55 dB of Es at 1024-QAM, a
  third of the fixed-error share. This was reasoned, not measured.
- Phase jitter was measured on the clean profile only, since the echo
  cases did not reach the decision-directed detector.
- The level-step model runs the AGC at two samples per symbol without the
  interpolator, in floating point, and was not compared with the
  testbench's bit-exact AGC model.
- The model carries the study's switches (a decision given from outside,
  the stop-and-go start, the level sets of the restore and the bounds of
  the slicer gain), all off or at the values above unless a study build
  sets them. With them, ``make test-eq-converge``, ``make test-eq-echo``
  and ``make test-eq-echo-loop`` give the release figures unchanged for
  16- to 256-QAM (``test-eq-converge`` keeps its known miss), and ``make
  eq-1024-step`` gives the figures above unchanged. ``make test-eq``,
  ``test-eq-thresh`` and ``test-eq-restart`` passed against the model
  before the bounds were added and were not run again. The top level was
  not run, since no RTL changed.
