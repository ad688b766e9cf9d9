Interpolator, timing NCO and timing detector
=============================================

The interpolator (``dh_interp``) resamples each channel from the AGC output
rate to exactly two samples per symbol. It is a decimating, or transposed,
Farrow structure: its continuous prototype h(t) is scaled to the output
interval T/2, so the same filter rejects what would alias at every input rate.
The timing NCO is the modulo-1 counter of the reference thesis
("Konzeption und Implementierung einer digitalen Symboltaktsynchronisation
für DVB-C", section 5.5), but it counts output intervals per input sample.
Its phase is then the fractional position of each input sample on the output
grid, which is what the transposed structure needs, and no divide is
required.

For every input sample the NCO advances, each of the sixteen output
accumulators adds the sample times its tap weight, and when the phase wraps
the oldest accumulator leaves as one interpolant and the others shift down. An input
sample therefore yields at most one interpolant. A sample without a wrap
yields none (a skip). A stuff cannot occur.

The timing detector (``dh_ted``) computes a Gardner error once per symbol,
runs a PI loop filter and posts its terms to a timing mailbox inside
``dh_interp``. In tracking it takes the matched-filter output. During
acquisition it takes the derotator output through a fixed wide low-pass
(``dh_ted_prefilter``), so the timing loop closes from the channel's start
beside the carrier frequency loop. It also runs the timing lock detector
that the acquisition sequencer reads.

Prototype
---------

h(t) spans L = 16 output intervals and is a polynomial of degree 4 on each
interval (section 5.6.1 of the thesis describes the Farrow form). It is
symmetric and continuous, and it is zero at its ends. The eight pieces are
fitted by a minimax linear program at roll-off 0.4 and a carrier offset of
12% of the symbol rate. In output intervals the band edge is then 0.41
(0.82 Rs) and the stopband starts at 0.59 (1.18 Rs). Every smaller roll-off
has a narrower band and a later stopband, so a fit at 0.4 holds for all
roll-offs from 0.11 up.

The figures are computed from the spectrum H(f) of the prototype at a
constant ratio r (output intervals per input sample). A tone at f leaves as
H(f) at f plus images H(f - l/r) for every l != 0. The in-band error is the
power of (H(f) - 1) and of the images for \|f\| up to the band edge. The
rejection is the inverse of the total power that a tone between the
stopband edge and the input Nyquist frequency leaves at the output. Images
above 16 output rates are left out.

At a ratio r = p/q in lowest terms, images l and l + p land on the same
output frequency and add as amplitudes, not as powers. At 4.0 samples per
symbol (r = 1/2) every image adds to the signal itself. The figures are
therefore the worst case over 120 ratios from 2.05 to 4.6 samples per
symbol, with powers summed, and over every ratio p/q in that range with p up
to 6, with the images of each class summed as amplitudes. The fit holds
these class sums for p up to 4. A fit on summed powers alone had left the
first L = 16 design at -44.9 dB at r = 1/2, where ``tb_interp`` measured
the same figure.

``make interp-study`` (``dv/scripts/farrow/farrow.py study``) prints the
candidates, the chosen table by roll-off and the worst case over roll-off
and ratio, and fails if a target is missed. Targets are an in-band error of
at most -45 dB and a rejection of at least 35 dB. The candidates, each
fitted with the same weights and judged at roll-offs 0.11 and 0.4:

====== ====== ========== ============
Length Degree In-band dB Rejection dB
====== ====== ========== ============
10     4      -32.0      31.6
12     4      -37.3      37.1
14     4      -43.5      42.6
16     3      -30.9      34.2
16     4      -47.9      48.0
16     5      -47.8      49.2
18     4      -46.1      49.9
====== ====== ========== ============

We chose L = 16 and degree 4, the shortest form that meets both figures.
With the 15-bit coefficient table it reaches -48.0 dB in-band error and
48.0 dB rejection at each roll-off taken (0.11, 0.15 and steps of 0.05 up to
0.4), which is the worst case over roll-off and ratio. The previous L = 10
prototype, fitted at roll-off 0.15, reached -20.1 dB and 19.3 dB at 0.4 by
the earlier figures, which summed all images as powers. No
band-limit filter is needed ahead of the interpolator.

``make interp-table`` writes ``rtl/interp/dh_interp_coef_pkg.sv`` from the
same fit. Each piece i is stored as c0 + c1 u + ... + c4 u^4 with
u = s - 1/2 in its interval, scaled by 2^15. Even and odd parts in u give
the taps on both sides of the output from one evaluation.

Prototype for 1024-QAM
~~~~~~~~~~~~~~~~~~~~~~

1024-QAM needs an in-band error of about -53 dB at roll-off 0.15 over 2.05
to 4.6 samples per symbol, while the other roll-offs keep the targets above.
The release form reaches only -48.0 dB at 0.15, the same figure as at 0.4,
because its worst case is set by the passband ripple and the images across
the whole band, not at the band edge. Wider words cannot help, since the
error comes from the length and the degree.

We propose L = 20 and degree 5, fitted exactly as the release form (roll-off
0.4, stop weight 0.2, class sums for p up to 4) and rounded to the same
15-bit table. ``make interp-study`` prints the candidates below after the
release figures and fails if the proposed form misses its figure at 0.15 or
a release target at any roll-off. The first row is the release form. Longer
forms of degree 4 did no better than it with the weights tried, and a tighter
stop weight only trades passband for stopband.

====== ====== =========== =============== =============== ============ ===========
Length Degree Stop weight In-band at 0.15 In-band at 0.4  Rejection at Multipliers
                          dB              dB              0.4 dB
====== ====== =========== =============== =============== ============ ===========
16     4      0.2         -48.0           -48.0           48.0         13
16     5      0.1         -45.8           -45.7           51.1         13
18     5      0.2         -52.8           -52.8           54.7         14
18     5      0.3         -53.3           -53.3           52.5         14
20     4      0.1         -44.8           -44.8           50.4         16
20     5      0.2         -58.5           -58.5           59.5         16
24     4      0.1         -45.9           -45.9           51.7         18
====== ====== =========== =============== =============== ============ ===========

With its 15-bit table the proposed form gives -58.5 dB in-band error and
59.5 dB rejection at each roll-off taken (0.11, 0.15 and steps of 0.05 up to
0.4). The forms of length 18 sit at the -53 dB line with no margin.

The multipliers are counted as in the synthesis figures below. The 40 tap
products of an input sample take 14 multipliers over the three cycles of a
beat. The powers u^2 to u^5 and the two gain products are six products, so
two multipliers still cover them: one forms u^2, u^3 and u^5 = u^2 u^3, the
other the gain products and u^4. The unit then holds 16 counted multipliers
instead of 13, and the block 83 of its 96. The constant products grow from
8 x 5 to 10 x 6 coefficients and are not counted. The context gains four
accumulator pairs (176 bits, 935 in all), which takes four words of 256
bits instead of three, and the delay L/2 grows to 10 output intervals, which
moves the warm-up and the first output.

The RTL still carries L = 16 and degree 4, and ``make interp-table`` still
writes that form. A build of the proposed form passed the unit benches
against the model, the open-loop traces and the read proof, but on it the
burst channel of ``test-tb-echo`` was restarted after its burst and
``test-tb-agc-step-odd`` saw a lock fall after a step in constant modulus,
where both pass with the release form. Its one more symbol of delay in the
timing loop and the longer level-step span that the derotator and equalizer
holds must cover are the first suspects, but the cause was not traced, so
the form was taken out again. The share of the interpolator in the 1024-QAM noise budget
is given in the architecture note.

Timing NCO
----------

The per-channel state is the phase P (unsigned Q0.24), the carried phase
step S (signed, 28 bits, Q3.24), the strobe parity and the warm-up count
(see output timing). At the first beat of the channel's slot the stage
forms

    C = clamp(mode.ratio + I, 0, 2^24)
    S = sat28(S + R)

where I is the mailbox frequency term and R the summed proportional term,
both taken as zero while ``loopctl.timing_enable`` is clear. R is cleared when
it is taken. Then for every input sample (``data_valid`` set):

    A = C + S
    adv = clamp(A, 0, 2^24)
    S = A - adv
    P = P + adv, and a carry out of bit 23 is a wrap

The advance per input sample is therefore held between 0 and 1.0 output
interval, and what the clamp holds back of a phase step is carried into the
following samples. No input sample can end two output intervals, so a large
timing error (for example after a 20 dB level step) never loses a T/2
sample. A sample whose advance is clamped, or a slot whose C is clamped,
pulses ``o_clamp_valid`` with ``o_clamp_chan`` for that sample.

mode.ratio is 2 x Rs x D / 16 MHz in Q0.24 (14,512,292 at 6.92 MBaud and
D = 1). The register file must refuse a ratio above **16,368,015
(0xF9C18F)**, which is fewer than 2.05 input samples per symbol, as a config
error. The figures above are confirmed down to a ratio of 7,294,442
(0x6F4DEA, 4.6 samples per symbol).

Output timing
-------------

A channel starts with P = 0, S = 0, empty accumulators, the parity clear and
a warm-up count of 3. Count the channel's input samples
m = 0, 1, 2, ... from the first sample that the stage receives with the fresh
context. Without a phase step, sample m ends at output position
tau(m) = (m + 1) x ratio / 2^24.

Output k sits at input-sample position

    s(k) = k x 2^24 / ratio - 1

and it is an on-time (``strobe`` = 1) sample for even k and a midpoint for
odd k. The prototype is centred, so its delay is L/2 = 8 output intervals:
interpolant k is formed with the first input sample m for which
tau(m) >= k + 8. The first one formed is k = -7. While the warm-up count is
not zero a wrap forms an interpolant that does not leave, and the count
steps down, so k = -7, -6 and -5 are dropped and the first interpolant that
leaves is the on-time sample k = -4. The output sequence is therefore the
same as that of the earlier L = 10 prototype, only 3 output intervals later.
Outputs below k = 9 still lack early input samples and are part of the
start-up transient.

For an open-loop test, symbol j of the transmitter must therefore be centred
at input position s(2j) = 2j x 2^24 / ratio - 1. Any whole number of
symbols may be added to j.

A restart takes effect at the channel's next context prefetch, so samples
delivered in the slot in which the restart arrives still use the old
context.
At the top level every such sample carries the old epoch and is dropped at
the epoch gate ahead of the interpolator and ahead of the timing detector,
as the equalizer note states under Restart within a slot, and the next swap
into the channel delivers the reset context in both stores.

Strobes per symbol
------------------

Once timing is locked, the NCO emits exactly one on-time interpolant per
transmitted symbol. ``dh_interp`` keeps no counter for this, but its output
makes the rule checkable at ``o_tok`` (``interp_tok`` at the top level):

- ``data_valid`` marks every interpolant and ``strobe`` the on-time ones.
  Within an epoch the on-time and midpoint interpolants of a channel
  alternate strictly, since the parity toggles at every wrap, the dropped
  ones included.
- An input sample ends at most one interpolant, and every interpolant after
  the warm-up leaves, so the input samples of a channel minus its
  interpolants are its skips.
- ``o_clamp_valid`` pulses for every clamped sample, and a channel whose
  control word is clamped is not locked.

A check counts a channel's strobes between two instants after its timing
lock post turns good and compares them with the symbols whose centres the
transmitter placed in the same stretch of input samples. They must agree
within one. ``tb_timing`` does this over the last quarter of its run (the
Strobes column below).

Formats
-------

=================== ================= ==============================================
Signal              Format            Meaning
=================== ================= ==============================================
``i_tok.data``      signed 16, Q0.15  AGC output, I and Q
``i_acq_tok.data``  signed 16, Q0.15  derotator output at the detector (``dh_ted``)
``o_tok.data``      signed 16, Q0.15  interpolant, unity gain in band, saturated
``o_tok.strobe``    1 bit             on-time sample, with ``data_valid`` only
``mode.ratio``      unsigned Q0.24    output intervals per input sample
``i_tim_integ``     signed Q0.24      frequency term, output intervals per input sample
``i_tim_prop``      signed Q0.24      phase step, output intervals
gain                unsigned Q0.16    mode.ratio bits 23 .. 8
=================== ================= ==============================================

Every input token leaves after a fixed latency with its header unchanged.
``data_valid`` is set when the sample wrapped the phase after the warm-up,
and a token without an interpolant leaves with zero data and ``strobe``
clear. Tokens
seen before the first slot start after reset leave without data.

Internally u and its powers are signed 18-bit values scaled 2^17, the tap
weights signed 18-bit values scaled 2^15, the gain-scaled input signed 18-bit
scaled 2^17, and the accumulators signed 22-bit values scaled 2^19. An output
is the accumulator rounded to 16 bits.

Timing mailbox
--------------

The mailbox holds, per channel, the frequency term I, the sum R of
proportional terms and a count of posts. A post (``i_tim_valid``) is
registered, then I is overwritten and ``i_tim_prop`` is added to R with
saturation to 28 bits. The slot's first token takes and clears R. A clear and
an add in one cycle keep the add, so no term is lost or applied twice.
Posts presented up to two cycles before the slot's first token at the stage
are applied in that slot, and later ones in the channel's next slot. Restart
of a channel clears its mailbox. A restart in the cycle of the slot's first
token also keeps that slot from taking R and I, because the registers still
hold the old epoch's terms in that cycle and the slot starts on a fresh
context.

Every post carries the channel and epoch of the on-time token its error was
computed from (``o_tim_chan``, ``o_tim_epoch``). At the top level a post
passes to ``i_tim_valid`` only when its epoch equals the channel's current
epoch and the channel's restart is not asserted in that cycle. The errors of
symbols that entered before a restart can leave the detector up to 12 cycles
later, and they are dropped there, so the restarted channel starts with I, R
and the count at zero.

Timing detector and loop filter
-------------------------------

``dh_ted`` keeps the last on-time sample y and the midpoint after it, from
the source of the gear (see the pre-filter below). At each on-time sample
y(k) that has both, it computes

    e = Re{conj(mid) x (y(k) - y(k-1))}

(section 5.3.1 of the thesis), which is positive when the samples are late.
e is taken from the Q0.30 product sum, raised by 2^o for the QAM order of
the active mode, shifted to 18 bits scaled 2^16 and saturated. The loop
filter then forms

    prop = e x Kp, posted as ``o_tim_prop`` (saturated to 24 bits)
    integ = integ + e x Ki (32 bits, scaled 2^32), posted as integ / 2^8

A positive error advances the phase, which moves the sampling instants
earlier. While ``loopctl.timing_enable`` is clear the integrator is held at
zero and the terms are still posted. ``loopctl.timing_track`` selects the
tracking gains.

Kp and Ki are programmable per channel and gear, as mantissa x 2^-shift
from ``tune.timing_acq`` and ``tune.timing_trk`` (the TIMING_GAIN_ACQ and
TIMING_GAIN_TRK registers), so the products are a 4-bit mantissa times the
error and an arithmetic shift. The gains are read live, by the channel and
gear of each error, one cycle before the loop filter uses them. The
integrator step saturates to 32 bits, which only a Ki shift below 6 can
reach. The reset values are:

======== ==================== ========================= =============================
Gear     Register value       Kp (output intervals)     Ki (output intervals/sample)
======== ==================== ========================= =============================
acquire  ``0x0904_0204``      4 x 2^-2                  4 x 2^-9
track    ``0x0D04_0504``      4 x 2^-5                  4 x 2^-13
======== ==================== ========================= =============================

The detector gain grows with the square of the level at its input, and the
AGC holds each order at its own setpoint (mean power of about 10, 20, 42, 82
and 170 level units for 16- to 256-QAM). The shift o is therefore 4, 3, 2,
1 and 0 for 16-, 32-, 64-, 128- and 256-QAM, which brings every order to
the loop gain of 256-QAM within 20%. It is read by the channel of each
error, one cycle ahead of the shift.

Beyond the order, the loop bandwidth still follows the AGC setpoint and the
matched-filter gain. We kept
the reset values, because no single pair serves every level that the block
sees today. In ``tb_timing`` (QPSK at 0.15 roll-off, the two channels below)
they acquire at an on-time level of 0.3 and 0.144 per axis, the second being
the level of the testbench's 256-QAM setpoint. At 0.088 per axis, the level
of an AGC setpoint of 16,384, neither channel acquired. Gains twelve times
larger (``0x090C_020C`` and ``0x0D0C_040C``) acquired at 0.088 but lost
channel 1 and 10 dB of MER on channel 0 at 0.144. These runs changed the
level and gains of a local copy and are not make targets.

The acquisition pair was later doubled from 4 x 2^-4 and 4 x 2^-11. In
``make test-tb-closed`` with the sequencer, the older pair gave timing lock
at the end of the second window of the lock detector on four channels, of
the third on three, and not within the sequencer's FREQ limit on one. With
the doubled pair seven channels had it at the end of their first or second
window, and in ``make test-tb-closed-mirror`` all eight did.

With the pre-filter the pair was doubled again, from 4 x 2^-3 and 4 x
2^-10. At the older pair one of 112 acquisitions of ``test-tb-closed`` and
its mirror (seed 7, channel 5) had no timing lock by the FREQ limit. A probe
of its mailbox posts in a scratch copy showed the integrator going the wrong
way in its first 500 errors, to about -2,000 ppm against +4,000, and
pulling in only after 14,000 symbols, while the other channels of the run
pulled in after 700 to 4,000 errors. The pull-in time of the PI loop grows
with the square of the rate difference over the cube of its natural
frequency, so a noise excursion to the wrong side lengthens it sharply. In
the floating-point model, with the gains scaled to the block's (a detector
input power of 0.045, taken from the spread of the posted errors), the
older pair pulled 4,000 ppm in after 500 to 3,500 symbols at 256-QAM,
roll-off 0.15 and 10% (24 seeds), and missed 5,000 symbols in 3 of 12 seeds
at 64-QAM, roll-off 0.11 and 12%. Doubling both gains gave 150 to 580 and
210 to 2,310 symbols, also with 10 symbols of loop delay. Four times the
gains gave 80 to 420 symbols, but in ``tb_timing``, whose detector input is
four times stronger, the loop then followed the noise of channel 1 so
closely that its lock posts over the noise were neither good nor bad, so we
took the doubled pair.

The tracking pair was raised from 4 x 2^-6 and 4 x 2^-15 to twice the
bandwidth at the same damping. With the fourth-power phase error of the
carrier loop (derotator note) the older pair passed ``make test-tb-closed``
on seven channels and its mirror on eight, and the raised pair on eight
and eight. A channel that enters the sequencer's PHASE state at the first
window of the lock detector can still be pulling in its clock offset, and
the tracking gear must finish that pull-in.

Acquisition pre-filter
----------------------

Behind the matched filter the detector sees the carrier offset that the
frequency loop has not removed yet. The SRRC then cuts one band edge, and
the timing information of a Gardner detector lies in the two excess bands
around plus and minus Rs/2, so its S-curve flattens. We computed the slope
of the mean error at the symbol centre, per symbol of timing offset, for a
matched filter of unity DC gain and symbols of unit power, in a
floating-point model outside the project:

============ ========== ============= =============
Roll-off     No offset  Offset 10% Rs Offset 12% Rs
============ ========== ============= =============
0.11         0.315      0.000         -0.001
0.15         0.435      0.047         0.012
0.25         0.727      0.353         0.252
0.4          1.146      0.861         0.760
============ ========== ============= =============

The mean error stays zero at the centre, but at roll-off 0.15 and 12% the
slope is 3% of its value without offset, so the detector's noise moves the
integrator almost freely. In the same model a loop on the matched-filter
output at roll-off 0.15, 12%, +4,000 ppm and 30 dB SNR kept its integrator
within 310 ppm of zero for 8,000 symbols at each of four seeds, while the
same loop on the pre-filtered derotator output reached the offset within
10% after 6,600 to 7,500 symbols at three seeds and stood at 1,400 ppm at
the end at the fourth. The model's loop gains are its own (Kp 2^-6 and Ki
2^-14 per unit error), so its times are no figure of the block. We take
this flat S-curve to be the cause of the wrong-rate settling that restarted
channels at the FREQ limit. The integrator limit below bounds the wander.

During acquisition (``loopctl.timing_track`` clear) the detector therefore
takes the derotator output through a fixed 9-tap low-pass at T/2 with the
taps (-1, 1, -2, 2, 16, 2, -2, 1, -1) / 32, each a single power of two. Up
to 0.82 Rs, the widest roll-off plus the carrier range, its gain stays
within -2.2 and +1.7 dB of its DC gain, and it is 12 dB down at Rs. With it
the model's slope changes by at most 0.5% from no offset to 12% at roll-off
0.11, 2.5% at 0.25 and 6.4% at 0.4. The group delay is four T/2 samples, an even number,
so an on-time sample stays on time behind the filter.

The taps sum to one half. Without offset the slope behind a unity-gain
pre-filter is 3.3 times that of the matched filter at every roll-off of the
table, and the detector gain follows the square of the amplitude, so the
acquisition gear works at 0.82 times the tracking detector's gain. The
magnitudes of the taps sum to 7/8, so the output stays within 16 bits and
needs no saturation.

The derotator passes each token on 10 cycles before the matched filter
does. A queue of four samples in ``dh_ted_prefilter`` holds the derotator
samples until the detector receives the same token, and assertions check
that the queue neither overflows nor runs empty and that the channels match.
The eight past samples of the filter sit in the detector's context and take
every sample in both gears, so the filter is primed when the gear changes.
The arithmetic takes one add per stage:

#. front cycle: the new sample and the line give four pair sums and the
   centre
#. the two differences of pairs with equal weights
#. twice the first difference plus the second, and the centre plus one
#. 16 times that centre plus the side sum, shifted right by five (rounded
   half up)

The Gardner error, the sample history and the gear check therefore start
PRE_LATENCY = 4 cycles after the front cycle, in both gears, and the
tracking gear's matched-filter sample waits in a register pipeline for the
same time. The last sample of a slot then arrives after the swap and
updates the retired set.

The gear is taken at the slot boundary. The history records the gear of its
samples, and a sample of the other gear drops it, so no error mixes the two
sources, whose delays differ (4 against 20 T/2 samples). The first error of
the new gear comes at the second on-time sample after the change. The
integrator and the proportional sum go on unchanged, and the two gears'
detector gains differ by the factor of 0.82 above, so the change puts no
step into the NCO. The lock detector keeps the matched-filter samples in
both gears, because its thresholds rest on the raised-cosine contrast.

Integrator limit
----------------

The integrator is limited to plus or minus the channel's ratio times
TIMING_LIMIT.BOUND / 2^14, which replaces the saturation at 32 bits. The
bound follows the ratio, so one setting holds the same clock offset at every
rate, and its product is 24 x 8 bits, which is not counted as a multiplier.
The ratio and BOUND are read by the channel of each error one cycle ahead of
the product, and the bound is registered before the compare. The reset
BOUND of 98 gives 5,981 ppm, which covers the pull-in range of 4,000 ppm with
a margin of half of it.

A count of errors that find the integrator sum on the bound (``rest``, 10
bits) is kept in the context beside the integrator. Such an error sets the
integrator to the bound and counts, an error inside the bound leaves the
count alone, and a good verdict of the lock detector clears it. The
error that finds 1,023 sets the integrator to zero
instead, so the NCO runs at the programmed ratio again, clears the count and
marks its post with ``o_tim_reload``. The register file counts the reload in
TIMING_RELOADS and sets STATUS bit 22 (TIMING_RELOAD). While the loop is
open the integrator and the count are held at zero.

The count is read two cycles before its write-back, so a clear between the
read and the write-back would be overwritten by the old count. The verdict
clears the count 8 cycles after the slot's first token, and the slot's
first integrator read comes at 9 cycles, so the clear takes effect before
every error of the slot it judges. The errors of the previous slot that are
still in flight belong to another channel and update the retired set. An
elaboration check refuses latencies that would move the clear past the
first read, and the assertion ``a_clear_before_read`` checks every clear
against the two integrator stages in flight.

The count is not cleared inside the bound because a loop that slips near
its bound leaves the bound in every slip cycle. In ``tb_timing``, with the
offset of 4,000 ppm and a bound of 2,258 ppm, a count of errors in a row
never reached 1,024 in 20,000 symbols, while the count above, at a bound of
2,014 ppm, reached it twice (runs of earlier versions of the testbench). A
locked loop is judged good in every slot, so it is never reloaded, whatever
its rate.

Timing lock detector
--------------------

The lock figure is the contrast between the power of on-time and midpoint
samples at the detector input,

    C = (P_on - P_mid) / (P_on + P_mid)

summed over the last four sub-windows of 2,048 on-time samples each, 8,192
in all. With the strobes on the symbol centres the raised-cosine pulse gives
C = alpha / (4 - alpha), which is 0.028 at roll-off 0.11, 0.039 at 0.15 and
0.11 at 0.4. While the loop slips, and over noise, the two sums are equal on
average and C is near 0. The ratio does not depend on the QAM order, the
signal level or the loop gains, which the integrator's own spread does (it
follows Ki and the square of the level, so it would need a threshold per
setting). The price is a long window, since the contrast at small roll-off
is a few percent. The sliding window gives a verdict every 2,048 symbols on
the noise of 8,192.

Each sample is cut to bits 14 to 7, saturated to 8 bits, and its power
p = re^2 + im^2 (8 x 8 products) is added to the sub-window's sum S and,
with the sign of its phase (plus for on-time, minus for midpoint), to its
difference D, both 27 bits. The on-time sample that completes a sub-window
stores S / 2^10 and D / 2^10 (17 bits each, rounded down) in place of the
oldest of the four kept sub-windows and starts the next one from zero.
The midpoint samples after it belong to the next sub-window. The running
sums, the sample count, the number of kept sub-windows and the slot of the
oldest travel in the channel's context. The kept sub-windows sit in a
register file of ``NUM_CHANNELS`` x 4 words of 34 bits (one
fakeregfile_64x64), written in the power cycle of the completing sample.

At the first beat of each slot the four kept sub-windows of the slot's
channel are read and judged. The reads fall in the slot's front cycles and
in the cycles before them, and a write only ever falls in the cycle after a
front, so the two ports never meet on one word. A running total takes one
add per read, and the compare follows:

- good when the sum of D exceeds 2^-6 (0.0156) of the sum of S
- bad when it is at or below 2^-8 (0.0039) of it, which includes an
  all-zero input
- neither in between, which is the hysteresis, and neither while fewer than
  four sub-windows have been kept since the start, the restart or the
  enable of the loop

The verdict is posted with the slot's channel and epoch at the slot's last
beat (``o_lock_valid``, ``o_lock``), exactly once per slot. A sub-window
that completes within a slot is first judged in the channel's next slot,
with one exception: kept sub-windows 1 and 2 are read after the slot's first
sample has been summed and sub-window 3 after its second, so a sub-window
that those samples complete into one of them counts in the same slot's
verdict. Whether the loop had four sub-windows is taken before the first
sample. While
``loopctl.timing_enable`` is clear the kept sub-windows are dropped and
every post is bad, and once the loop is enabled the posts carry neither
verdict until four sub-windows are complete. The rounding of the kept
values is at most 4 LSB of the summed D, below 0.2% of contrast at the
16-QAM setpoint, where the summed S is about 2,500.

Level-step hold
~~~~~~~~~~~~~~~

A token whose ``hold`` flag is set, and the 56 T/2 samples of the channel
after the last such token, still carry a sample taken during an AGC level
step: the interpolator spreads each input sample over the 16 output
intervals of its prototype, and the matched filter holds 40 samples behind
the newest (``TED_HOLD_SPAN`` = 16 + 40 in ``dh_interp_pkg``). For these
samples the detector computes no error, so nothing is posted to the timing
mailbox, the proportional sum gets no term and the integrator keeps its
value. The NCO goes on with the integrator it has. Each held sample also
clears the stored on-time and midpoint samples, so the first error after
the hold is formed from samples that all came after it. The lock detector
leaves the held samples out of its sums and its sample count. The count of
samples still to hold is kept per channel in the context.

False verdicts
~~~~~~~~~~~~~~

The rates below are a Gaussian estimate, to be replaced by the counting
runs of the lock detector at the top level. For N = 8,192 on-time and as
many midpoint samples with independent, exponentially distributed powers,
the contrast has a standard deviation of 1 / sqrt(2N) = 0.0078 around its
mean. Neighbouring T/2 samples are correlated through the pulse, which
raises the spread, so the rates are a lower bound on what the runs will
show.

===================================== ============ ============ =============
Case                                  Mean C       Per verdict  Rate
===================================== ============ ============ =============
false lock during pull-in (slipping,  0            2.3% read    3 verdicts in
mean zero), either roll-off                        good         FREQ: 6.8% at
                                                                most
false unlock when locked, roll-off    0.028        9.1e-4 read  one in 2.3
0.11                                               bad          million
                                                                symbols
false unlock when locked, roll-off    0.039        3.6e-6 read  one in 570
0.15                                               bad          million
                                                                symbols
locked verdict not good, roll-off     0.028        5.3%         (delays lock
0.11                                                            by 2,048)
locked verdict not good, roll-off     0.039        0.14%
0.15
===================================== ============ ============ =============

``make test-tb-lockdet`` (roll-off 0.15) and ``make test-tb-lockdet-011``
(0.11, loaded set) count the verdicts against the testbench's timing
truth, at 256-QAM and 6.92 MBaud with the loops closed by the sequencer and
channels restarted after each transport-stream lock. Both were run on this
build merged with the equalizer's phase loop and the derotator's offload:

============ ============================== ============================ ==============================
Roll-off     False good while slipping      Acquisitions with a false    Unlocks while locked
                                            timing lock
============ ============================== ============================ ==============================
0.15         0 in 137 verdicts              0 in 33                      0 in 188 verdicts
0.11         0 in 157 verdicts              0 in 37                      0 in 160 verdicts
============ ============================== ============================ ==============================

None of the counts exceeds the estimate. The samples are small: no false
good in about 150 verdicts bounds the rate only at 2% (95%), so the runs
confirm the estimate of false locks without narrowing it, and say nothing
of false unlocks at the rates above.

A single bad verdict drops LOCK.TIMING, because the verdict is posted in
every slot until the next one and the sequencer needs 16 bad posts in a
row. Verdicts overlap by three quarters of their window, so false ones come
in clusters and the rates above count each verdict. With the earlier
window of 2,048 samples the same estimate gave 16% false good windows in
pull-in and a false unlock every 35,000 symbols at roll-off 0.11.

Latency
-------

====================================== ==========================================
Path                                   Cycles
====================================== ==========================================
``i_tok_valid`` to ``o_tok_valid``     14, every token
sample to ``o_clamp_valid``            4 after its ``i_tok_valid``
``i_tim_valid`` to the mailbox         1
on-time token to ``o_tim_valid``       12 after its ``i_tok_valid`` in ``dh_ted``
token to its filtered sample           5 after its ``i_tok_valid`` in ``dh_ted``
last beat to ``o_lock_valid``          8 after its ``i_tok_valid`` in ``dh_ted``
====================================== ==========================================

Context and RAM
---------------

Both units keep their per-channel state in a ``dh_ctx`` store. The NCO fields
are read and written within the beat of their sample. The accumulators of a
slot's last three beats are updated after the swap, in the retired set, and
the same holds for the sample history of the slot's last sample and the
integrator of its last errors in ``dh_ted``.

========= ============================================ ====== ===== ================== =====
Unit      Fields                                       Bits   Word  RAM                Drain
========= ============================================ ====== ===== ================== =====
interp    16 x 2 accumulators (22), S (28), P (24),    759    256   fakeram7_64x256,   9
          parity, warm-up count (2)                                 3 rows per channel
ted       last on-time and midpoint samples (2 x 32),  441    64    fakeram7_128x64,   8
          their flags and gear, integrator (32) and                 7 rows per channel
          its count on the bound (10), pre-filter
          line (8 x 32), hold count (6), lock
          detector (count 11, kept sub-windows 3,
          oldest slot 2, sum and difference 2 x 27)
========= ============================================ ====== ===== ================== =====

The pre-filter line and the limit count took the detector's context from
174 bits in 3 rows to 441 bits in 7 rows, 56 of the macro's 128 rows at
eight channels. The drain went from 4 to 8 cycles with the later error.
Drain, write-back and prefetch then end 23 cycles after the swap, within
the 48 of a slot (``dh_ctx`` checks this at elaboration).

Pipelining and synthesis
------------------------

Every path of both units must close within 90% of the 2,604 ps period, so
that layout keeps at least 260 ps. Each stage holds one 18 x 18 product, one
constant product or one sum, and the datapath follows a few rules beyond
that:

- The 2 x 16 tap products of an input sample share 11 multipliers over the
  three cycles of a beat. Multiplier m forms product 3m + s in cycle s.
- Two multipliers form u^2, u^3, u^4 and both gain products, each taking one
  product per cycle.
- The accumulators take the working or the retired set by a registered flag
  that records a swap since the beat entered, not by a channel compare.
- The timing mailbox forms its saturated sums from registers alone, and the
  slot's first token only selects among them.

Synthesis trades any time left in a path for area, so at the normal aim of
the whole period every path ends near zero slack and the margin cannot be
read from it. The margin was therefore checked with the synthesis script of
``tools/`` and the estimate's aim set to 0.9 of the period, on a local copy
(not a make target). The slack below is against that aim, so a positive
figure leaves at least 260 ps at 384 MHz. Unit runs at eight channels:

========= ===== ========== ============ ================================ ==============
Unit      Flops Area um2   Multipliers  Worst estimated path             Slack at 0.9
========= ===== ========== ============ ================================ ==============
interp    6,032 6,335      13           constant product of u^4          +24.8 ps
ted       1,014 1,047      1            Gardner multiplier               +41.6 ps
========= ===== ========== ============ ================================ ==============

The unrepaired netlists (ideal clock, wide nets not buffered) show +213.9 ps
and +231.4 ps at the full period. Multipliers with both operands wider than
8 bits:

========= ===== ==================================================================
Unit      Count Use
========= ===== ==================================================================
interp    11    tap products, weight (18) times gain-scaled sample (18)
interp    2     u^2 then u^3, gain times I, u^4 and gain times Q (all 18 x 18)
ted       1     Gardner products (16 x 17, real part then imaginary part)
========= ===== ==================================================================

These unit figures predate the sub-window lock detector. In ``make
synth`` of the whole block at eight channels ``u_ted`` went from 969 to
1,036 flip-flops with it, and the register file of the kept sub-windows
adds one fakeregfile_64x64.

With the pre-filter and the integrator limit, ``make synth`` at eight
channels gave ``u_ted`` 2,141 flip-flops (from 1,036), mostly the two
context sets of 441 bits, the alignment queue and the pre-filter's stages,
and the whole block 44,054 flip-flops and 78 counted multipliers against
48,000 and 96, with a worst estimated setup slack of +83.4 ps, outside
``u_ted``. The pre-filter adds no multiplier. The bound's 24 x 8 product is
not counted, and ``u_ted`` still holds one counted multiplier. The 90% aim
of the unit runs above was not repeated for this build.

The constant products of the Farrow pieces, the loop gains and the lock
detector's 8 x 8 squares are not counted. Of the flip-flops of
``dh_interp``, 2,302 are the context sets and 1,880 the weights pipeline.

Verification
------------

``make test-interp`` runs the two testbenches of ``dv/unit/interp`` in the
simulator, with the registers of ``dh_interp`` starting from a random state,
and in Verilator (``--binary --timing --assert``).
``interp_model.py`` writes the vectors into ``build/interp``. Its model
follows the NCO rules above in integer arithmetic and computes every
interpolant in floating point from the float prototype. Two channels
alternate in slots, with a different ratio or case on each. Each interpolant
must agree with the model within 2 LSB plus 0.25 LSB per summed input
sample, and every token must leave after 14 cycles in order, with the
model's ``data_valid`` and ``strobe``. Skips and clamp pulses are counted
against the model.

The cases of ``tb_interp`` are a ratio sweep in seven pairs, samples with
random and alternate gaps at 6.92 and 1.74 MBaud (with mailbox posts that the
open loop must ignore), two ratios near 2.05 samples per symbol that force
skips, a control word clamped above 1.0 and below 0, the phase-step case,
which also posts a term one cycle ahead of a slot start, a restart of each
channel in mid-traffic, and a saturation case (a carried phase step beyond
its 28 bits, and a multi-tone input whose peaks clip at the input and
output). The restart clears the mailbox at once (a term
posted just before it is dropped) and the next slot starts from the reset
context. Each case ends with a block reset while its last tokens are still
in the pipeline, and the next case's first token follows in the first cycle
after reset. Both testbenches have a cycle watchdog.

Results of the last run:

.. list-table::
   :header-rows: 1

   * - Case
     - Figure
     - Target
   * - Ratio sweep, 2.05 to 4.6 samples per symbol, tones at 0.69 Rs and -0.5 Rs
     - in-band error -49.7 to -53.0 dB at the documented positions
     - -45 dB at most
   * - Ratio sweep, out-of-band tones from 1.32 Rs to 2.3 Rs
     - tone at the output -53.0 to -61.9 dB
     - -35 dB at most
   * - All cases against the model
     - -73.1 to -82.3 dB, worst 3.5 LSB (9.9 LSB after a 64-sample stall)
     - 2 LSB + 0.25 LSB per summed sample
   * - Skip
     - 22 to 26 skips per 768 samples, as the model
     - as the model
   * - Clamp
     - 96 and 64 clamp pulses, as the model
     - as the model
   * - Phase step of +3.15 intervals at phase 0.96, control word 0.865
     - 25 clamped samples with one interpolant each, none lost
     - as the model
   * - Carried phase step of 18.9 intervals, saturated at 8
     - 306 clamped samples, as the model
     - as the model

``dv/unit/interp/tb_timing.sv`` closes the loop: the detector reads the
interpolator output directly, one beat later, and its pre-filter reads the
same tokens as they leave the interpolator, as the derotator output leads
the matched filter's. The stimulus is QPSK with raised-cosine
pulses (roll-off 0.15) at 0.3 per axis, as the matched filter would leave
it, for 20,000 symbols per channel. Channel 0 runs at 6.92 MBaud with
+4,000 ppm. Channel 1 runs at 4.6 samples per symbol with -4,000 ppm, after
56,000 samples of Gaussian noise alone at the same power. Both start in the
acquisition gear and take the tracking gear halfway through their signal,
with the reset gains. Over the last quarter of the symbols the testbench
checks the MER with QPSK decisions (at least 25 dB, a unit check of the loop
and not the block's MER target), the number of on-time samples against the
symbols sent over the same input samples (within one), and the integrator
against the clock offset (within 10%). Channel 1 is restarted where its
signal starts and must acquire again.

The same run checks the lock posts. No post carries a verdict before a whole
window of on-time samples has been seen since the start or restart, no post
over the noise is good and at least one is bad, and every post over the last
eighth of the signal is good.

Every lock post of channel 0 is also compared with a testbench model of
the sub-window sums and the verdict, which follows the rules above and reads
kept sub-window 0 before the slot's first sample is summed, sub-windows 1 and
2 after it and sub-window 3 after the second sample, as the register file is
read and written.

It also checks the two additions of the acquisition gear. Every filtered
sample of channel 0 in that gear must equal the tap sum over the channel's
last nine samples, rounded half up, computed by the testbench. No post may
carry an integrator beyond the bound, and a reload must post zero after
1,016 to 1,023 posts on the bound since the channel's last good lock post
(the detector clears its count before the errors of the slot it judges, the
testbench at the post). After every good verdict of a channel, that
channel's next write-back must leave a count of 0 or 1, with no reload. A second pass, after a block reset, runs 44,000
samples per channel in the acquisition gear with channel 0's BOUND at 8
(488 ppm, an eighth of its offset) until its 20,000th sample and at the
reset value after it. Channel 0 must be reloaded at least once, its lock
posts must agree with the model, and some must be good at the end.

============ ========= =========================== ==================== ===================================
Channel      MER       Strobes                     Integrator (offset)  Lock posts
============ ========= =========================== ==================== ===================================
0, +4000 ppm 39.2 dB   4,994 for 4,994.00 symbols  -58,088 (-57,817)    first verdict after 8,201 samples,
                                                                        6,690 of 6,690 good at the end
1, -4000 ppm 38.1 dB   8,037 for 8,037.15 symbols  28,359 (29,296)      over noise 1,141 bad and 0 good,
                                                                        717 of 717 good at the end
============ ========= =========================== ==================== ===================================

The pre-filter matched the testbench's sum on all 19,985 filtered samples
of channel 0, and the lock posts the model on all 9,226 posts of channel 0.
Neither channel was reloaded at the reset bound. In the second pass channel
0 was reloaded once on the low bound, with every post within its bound, and
then locked, with 2,751 posts as the model and 345 good posts over the last
eighth. Over both passes 12,387 good verdicts were posted, 4 of them on a
count above zero, and all 6,059 write-backs that followed a clear counted
from zero. A copy of the detector with the clear one cycle later failed
that check and the assertion. The same results came from the simulator and
from Verilator.

Both channels carry the order 256-QAM, so the order shift is 0 and the
loop runs at the gains of the table above. With the older tracking pair the
MER was 45.4 and 43.6 dB. The raised pair costs about 6 dB here, where the
detector sees the interpolator output without the matched filter, and
about 0.5 dB at the top level.

Known issues
------------

- The timing loop has run only in ``tb_timing``, on the interpolator output
  without matched filter, derotator, carrier offset or noise on the signal.
- The loop gain follows the square of the level at the detector. The order
  shift removes the AGC setpoint of each order, but the reset gains do not
  acquire at 0.088 per axis (see the loop filter above).
- Before the integrator limit, channel 1 of ``tb_timing`` did not acquire
  after its noise without a restart (integrator at 281,255 for an offset of
  29,296), so the testbench restarts it where the signal starts, as an
  acquisition timeout would. The bound now holds the integrator within
  5,981 ppm over the noise, but the run without the restart has not been
  repeated.
- The acquisition gains were chosen on the floating-point model, with the
  loop gain scaled to the block's from the spread of the posted errors. The
  doubled pair was not tried against four times the older one at the top
  level.
- The 128-QAM failures of ``test-tb-pullin-odd`` and ``-odd-2`` happen in
  PHASE after timing lock, but their number moved with the timing
  acquisition. Of the 8 128-QAM acquisitions, 2 missed the 50,000-symbol
  target before the pre-filter, 1 with the pre-filter at the older gains,
  and 4 at the doubled gains. Eight acquisitions are too few to tell a
  trend, and the mechanism is not known.
- The lock detector still reads the matched-filter output, whose contrast
  the carrier offset also lowers before frequency lock. Most front ends
  therefore sit near 8,400 symbols, the AGC step plus the 8,192 on-time
  samples that the first verdict needs, while the model's loop pulls in
  after a few hundred symbols.
- The pre-filter's gain varies by -2.2 to +1.7 dB up to 0.82 Rs. Its effect
  on the detector was computed in the model at roll-offs 0.11 to 0.4 and
  offsets up to 12%, but the top-level runs only use roll-offs 0.11, 0.15
  and 0.25.
- The lock detector's false-lock and false-unlock rates are a Gaussian
  estimate. The counting runs found no false verdict, but in about 150
  verdicts per case, which confirms neither rate. With the echo profiles of
  ``test-tb-echo`` every channel had timing lock at the first verdict, seen
  by a probe in a scratch copy of that run, which itself fails at EQ_DD.
- No unit test sets the level-step flag, so the hold of the detector and of
  the lock sums is checked only by the assertions of ``dh_ted`` and the
  top-level step runs.
- Only 4 of the 12,387 good verdicts in ``tb_timing`` clear a count above
  zero, all in the limit pass, so the clear of a standing count is checked
  on few cases.
- No unit test opens the loop, so the bad posts of an open loop and the
  posts without a verdict after it is enabled are not checked.
- ``tb_timing`` does not compare the figures of channel 0 with a run
  without the restart of channel 1.
- The zero-crossing detector of the thesis is not offered for tracking.
- Neither unit has been taken through the router. The 90% margin was
  checked on unit runs with the estimate's aim changed in a local copy of
  the synthesis script, not by a make target.
- The in-band figure at a ratio p/q is exact only for p up to 6. Between
  such ratios the images drift in phase, and the error of a short stretch
  of samples can approach the amplitude sum.
